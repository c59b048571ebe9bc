foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)

# netlist before constraints
# Reset pins, driven outputs and the outputs that rst_n reaches are collected before the SDC is
# read, so that a case analysis, a disabled arc or a false path cannot drop one from its check.
set reset_pins {}
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ni {0 1}} {
    lappend reset_pins $pin
  }
}
set driven_outputs {}
foreach port [all_outputs] {
  if {[sta::pin_sim_logic_value [sta::get_port_pin $port]] ni {0 1}} {
    lappend driven_outputs $port
  }
}
set reset_outputs {}
if {[get_ports -quiet rst_n] ne ""} {
  foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only -flat] {
    if {[get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      lappend reset_outputs $pin
    }
  }
}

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
set clock [get_clocks -quiet clk]
if {$clock eq ""} {
  verdict 0 "no clock clk, clocks [llength [all_clocks]]"
} else {
  set period [get_property $clock period]
  set source [get_full_name [get_property $clock sources]]
  verdict [expr {[llength [all_clocks]] == 1 && $source eq "clk" && abs($period - $stated_period) <= 1e-3}] \
    [format "clocks %d, clock period %.3f ps at %s, stated %.3f ps" [llength [all_clocks]] $period $source $stated_period]
}

# recovery and removal at every reset pin that is not tied off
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

# Synthesis can drop every flop that rst_n clears, as in ilm_llr_scale, whose reset flops feed
# only a simulation assertion. The reset pins come from the netlist alone, so none can be hidden.
if {[get_ports -quiet rst_n] eq ""} {
  verdict [expr {[llength $reset_pins] == 0}] "no rst_n port, reset pins [llength $reset_pins]"
} elseif {[llength $reset_pins] == 0} {
  verdict [expr {$recovery == 0 && $removal == 0}] "rst_n port without reset pins in the netlist"
} else {
  verdict [expr {$untimed == 0}] \
    "reset pins [llength $reset_pins], without recovery or removal check $untimed"
  verdict [expr {$recovery > 0 && $removal > 0}] \
    "worst recovery slack $recovery_slack, worst removal slack $removal_slack"
}

# rst_n through logic to an output
foreach port $reset_outputs {
  set name [get_full_name $port]
  set max_paths [find_timing_paths -from [get_ports rst_n] -to $port -path_delay max]
  set min_paths [find_timing_paths -from [get_ports rst_n] -to $port -path_delay min]
  verdict [expr {[llength $max_paths] > 0 && [llength $min_paths] > 0}] "rst_n to $name timed"
}

# output hold
# Outputs driven by a constant have no path. Every other output must have a hold check.
set missing 0
set wrong 0
foreach port $driven_outputs {
  set paths [find_timing_paths -to $port -path_delay min]
  if {[llength $paths] == 0} {
    if {$missing == 0} {
      puts "output [get_full_name $port] without a hold check"
    }
    incr missing
    continue
  }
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
verdict [expr {[llength $driven_outputs] > 0 && $missing == 0 && $wrong == 0}] \
  "driven outputs [llength $driven_outputs], without a hold check $missing, required time other than $receiver_hold ps $wrong"

puts "constraint checks failed $failures"
exit [expr {$failures ? 1 : 0}]
