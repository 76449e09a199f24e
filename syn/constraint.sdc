# Pyracantha-RF timing constraints, 384 MHz

set clk_period 2604
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# Apply port delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The issue-stage bypass is the one combinational path from an input to an
# output. It gets what the two port delays leave, about 1 ns, and no exception.
