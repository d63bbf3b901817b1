# the flow reads clk_period to give abc its delay target
set clk_period 2353
set input_delay_max [expr {$clk_period * 0.20}]
set input_delay_min [expr {$clk_period * 0.05}]
set output_delay_max [expr {$clk_period * 0.20}]
set output_delay_min [expr {$clk_period * 0.05}]

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# hold is signed off with 10 ps to spare at both corners
set_clock_uncertainty -hold 10 [get_clocks i_clk]

# the synchronous reset is timed as a data input like every other port
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]
