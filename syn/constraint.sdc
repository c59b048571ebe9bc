set period 2713
create_clock -name clk -period $period [get_ports clk]

# io budget
# Unit ports meet registers in a neighbouring unit over short top-level wires, so each side
# keeps 30 % of the period and the hold budget assumes a receiver hold of 20 ps.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.3 * $period}] $inputs
set_input_delay -clock clk -min 20 $inputs
set_output_delay -clock clk -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# rst_n is asynchronous and enters through a reset synchronizer, so it has no clock relation
set_input_delay -clock clk -max 0 [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
