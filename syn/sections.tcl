foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SDC)

# cells and area of each instance kept at the top of the netlist
set cells [dict create]
set area [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set path [split [get_full_name $cell] /]
  set section [expr {[llength $path] > 1 ? [lindex $path 0] : "(top)"}]
  dict incr cells $section
  set cell_area [get_property [get_lib_cells -of_objects $cell] area]
  if {[dict exists $area $section]} {
    set cell_area [expr {$cell_area + [dict get $area $section]}]
  }
  dict set area $section $cell_area
}

# worst setup slack of the register and macro endpoints in each section
set slack [dict create]
set worst_pin [dict create]
foreach pin [all_registers -data_pins] {
  set path [split [get_full_name $pin] /]
  set section [expr {[llength $path] > 2 ? [lindex $path 0] : "(top)"}]
  set pin_slack [get_property $pin slack_max]
  if {$pin_slack eq "INF"} {
    continue
  }
  if {![dict exists $slack $section] || $pin_slack < [dict get $slack $section]} {
    dict set slack $section $pin_slack
    dict set worst_pin $section $pin
  }
}

foreach section [lsort [dict keys $cells]] {
  set worst "none"
  if {[dict exists $slack $section]} {
    set worst [format %.1f [dict get $slack $section]]
  }
  puts [format "section %s cells %d area %.1f slack %s" $section [dict get $cells $section] \
    [dict get $area $section] $worst]
}

# worst path of each section
foreach section [lsort [dict keys $worst_pin]] {
  set path [lindex [find_timing_paths -to [dict get $worst_pin $section] -path_delay max] 0]
  puts [format "path %s from %s to %s slack %.1f" $section \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
    [get_property $path slack]]
}
