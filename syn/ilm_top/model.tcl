foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC)

# The netlist's top is the unit's wrapper, and the model takes the unit's name, which the glue's
# instances refer to.
write_timing_model -library_name $::env(UNIT) -cell_name $::env(UNIT) $::env(MODEL)

# outputs past the sender's share
# The required time of an output is the period less its 30 % output delay, so the arrival is that
# less the slack. Buses are reported once, at their latest bit.
set period [get_property [get_clocks clk] period]
set share [expr {0.3 * $period}]
set latest [dict create]
foreach path [find_timing_paths -to [all_outputs] -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1] {
  set port [get_full_name [get_property $path endpoint]]
  regsub {\[[0-9]+\]$} $port {} bus
  set arrival [expr {$period - $share - [get_property $path slack]}]
  if {![dict exists $latest $bus] || $arrival > [dict get $latest $bus]} {
    dict set latest $bus $arrival
  }
}
set late 0
foreach bus [lsort [dict keys $latest]] {
  set arrival [dict get $latest $bus]
  if {$arrival > $share} {
    puts [format "late output %s %.0f ps %.2f of the period" $bus $arrival [expr {$arrival / $period}]]
    incr late
  }
}
puts [format "outputs timed %d, late %d, share %.0f ps" [dict size $latest] $late $share]
