foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SDC)

write_timing_model -library_name $::env(UNIT) $::env(MODEL)
