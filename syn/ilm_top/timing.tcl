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

# The reset net out of the synchronizer is unbuffered until placement, so only data pins are timed
# here and recovery is left to layout.
report_checks -path_delay max -path_group clk -group_path_count 5 -fields {fanout}
set worst [lindex [find_timing_paths -path_delay max -path_group clk -sort_by_slack] 0]
puts "worst slack max [format %.2f [get_property $worst slack]]"
