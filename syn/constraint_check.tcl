foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SDC)

# Each check prints one line and counts a failure. The netlist is read before placement, so
# its clock is ideal and an output's hold requirement is the receiver hold itself.
set stated_period [expr {1.0e6 / 368.64}]
set receiver_hold 20.0
set failures 0

proc verdict {ok text} {
  global failures
  if {$ok} {
    puts "pass $text"
  } else {
    puts "fail $text"
    incr failures
  }
}

# clock
set period [get_property [get_clocks clk] period]
verdict [expr {$period <= $stated_period + 1e-3}] [format "clock period %.3f ps, stated %.3f ps" $period $stated_period]

# recovery and removal at every reset pin that is not tied off
set reset_pins {}
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    continue
  }
  lappend reset_pins $pin
}
set untimed 0
foreach pin $reset_pins {
  if {[get_property $pin slack_max] eq "INF" || [get_property $pin slack_min] eq "INF"} {
    incr untimed
  }
}

# A path end is read before the next search, which frees it.
proc async_paths {delay} {
  set paths [find_timing_paths -path_group asynchronous -path_delay $delay -sort_by_slack]
  if {[llength $paths] == 0} {
    return {0 none}
  }
  return [list [llength $paths] [format %.2f [get_property [lindex $paths 0] slack]]]
}
lassign [async_paths max] recovery recovery_slack
lassign [async_paths min] removal removal_slack
if {[llength $reset_pins] == 0} {
  puts "pass no reset pins"
} else {
  verdict [expr {$untimed == 0}] \
    "reset pins [llength $reset_pins], without recovery or removal check $untimed"
  verdict [expr {$recovery > 0 && $removal > 0}] \
    "recovery paths $recovery, worst slack $recovery_slack, removal paths $removal, worst slack $removal_slack"
}

# rst_n through logic to an output
set reset_fanout {}
if {[get_ports -quiet rst_n] ne ""} {
  set reset_fanout [get_fanout -from [get_ports rst_n] -endpoints_only -flat]
}
foreach port $reset_fanout {
  if {[get_property $port direction] ne "output" || [get_property $port is_port] == 0} {
    continue
  }
  set name [get_full_name $port]
  set max_paths [find_timing_paths -from [get_ports rst_n] -to $port -path_delay max]
  set min_paths [find_timing_paths -from [get_ports rst_n] -to $port -path_delay min]
  verdict [expr {[llength $max_paths] > 0 && [llength $min_paths] > 0}] "rst_n to $name timed"
}

# output hold
set wrong 0
set checked 0
foreach port [all_outputs] {
  set paths [find_timing_paths -to $port -path_delay min]
  if {[llength $paths] == 0} {
    continue
  }
  incr checked
  # a hold check's slack is arrival less required
  set path [lindex $paths 0]
  set arrival [get_property [lindex [get_property $path points] end] arrival]
  set required [expr {$arrival - [get_property $path slack]}]
  if {abs($required - $receiver_hold) > 1e-3} {
    if {$wrong == 0} {
      puts [format "output [get_full_name $port] hold required %.2f ps" $required]
    }
    incr wrong
  }
}
verdict [expr {$checked > 0 && $wrong == 0}] \
  "outputs with a hold check $checked, required time other than $receiver_hold ps $wrong"

puts "constraint checks failed $failures"
exit [expr {$failures ? 1 : 0}]
