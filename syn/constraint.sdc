set period 2713
create_clock -name clk -period $period [get_ports clk]

# io budget
# Unit ports meet registers in a neighbouring unit over short top-level wires, so each side
# keeps 30 % of the period and the hold budget assumes a receiver hold of 20 ps.
# Port delays are taken from a flop clock pin because the neighbouring register sits behind a
# clock tree of the same latency. 30 ps is the fast-corner clock-to-q of that register.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set launch [lindex [get_pins -of_objects [get_cells -filter "ref_name =~ *DFF*"] -filter "lib_pin_name == CLK"] 0]
set_input_delay -clock clk -max [expr {0.3 * $period}] -reference_pin $launch $inputs
set_input_delay -clock clk -min 30 -reference_pin $launch $inputs
set_output_delay -clock clk -max [expr {0.3 * $period}] -reference_pin $launch [all_outputs]
set_output_delay -clock clk -min 20 -reference_pin $launch [all_outputs]

# rst_n is asynchronous and enters through a reset synchronizer, so it has no clock relation
set_input_delay -clock clk -max 0 [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
