foreach lib [concat $::env(LIBS) $::env(MODELS)] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design ilm_top
read_sdc $::env(SDC)

# unit models
set missing 0
foreach unit [get_cells -filter "ref_name =~ ilm_*"] {
  set name [get_property $unit ref_name]
  if {[get_lib_cells -quiet */$name] ne ""} {
    puts "model [get_full_name $unit] $name"
  } elseif {$name in $::env(UNMODELLED)} {
    puts "untimed [get_full_name $unit] $name"
  } else {
    puts "error: no timing model for [get_full_name $unit] $name"
    incr missing
  }
}
if {$missing} {
  exit 1
}

# reset paths
# The synchronized reset reaches every unit on one net that is unbuffered until placement, so
# its paths are reported first and on their own line. The data paths are then timed with the
# synchronizer's flops false-pathed, and the worst of them is the figure of the top level.
set sync_flops [get_cells {u_rst_sync.*}]
if {[llength $sync_flops] == 0} {
  puts "error: no reset synchronizer flops"
  exit 1
}
set reset_paths [find_timing_paths -from $sync_flops -path_delay max -sort_by_slack]
if {[llength $reset_paths] == 0} {
  puts "error: no timed path from the reset synchronizer"
  exit 1
}
puts "reset slack max [format %.2f [get_property [lindex $reset_paths 0] slack]]"
report_checks -from $sync_flops -path_delay max -fields {fanout cap}

# data paths
set_false_path -from $sync_flops
report_checks -path_delay max -path_group clk -group_path_count 5 -fields {fanout}
set worst [lindex [find_timing_paths -path_delay max -path_group clk -sort_by_slack] 0]
puts "worst slack max [format %.2f [get_property $worst slack]]"
