# 368.64 MHz
set period [expr {1.0e6 / 368.64}]
create_clock -name clk -period $period [get_ports clk]

# io budget
# Unit ports meet registers in a neighbouring unit over short top-level wires, so each side
# keeps 30 % of the period. The receiver's hold is 20 ps, which is a minimum output delay of -20.
# Port delays are taken from a flop clock pin because the neighbouring register sits behind a
# clock tree of the same latency. 30 ps is the fast-corner clock-to-q of that register.
# rst_n of a unit is the output of the reset synchronizer's last flop, so it is timed like the
# other inputs, and its release is checked for recovery and removal at every reset pin.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set launch [lindex [get_pins -of_objects [get_cells -filter "ref_name =~ *DFF*"] -filter "lib_pin_name == CLK"] 0]
set_input_delay -clock clk -max [expr {0.3 * $period}] -reference_pin $launch $inputs
set_input_delay -clock clk -min 30 -reference_pin $launch $inputs
set_output_delay -clock clk -max [expr {0.3 * $period}] -reference_pin $launch [all_outputs]
set_output_delay -clock clk -min -20 -reference_pin $launch [all_outputs]

# The pin rst_n of ilm_top is asynchronous and reaches only the reset synchronizer, whose flops it
# clears directly, so it has no clock relation there.
if {[current_design] eq "ilm_top"} {
  set_false_path -from [get_ports rst_n]
}
