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

report_checks -path_delay max -group_path_count 3 -fields {fanout}
report_tns
report_worst_slack -max
