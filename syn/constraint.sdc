current_design $::env(DESIGN_NAME)

set clk_period 12.5
set input_max [expr {$clk_period * 0.3}]
set input_min 0.5
set output_max [expr {$clk_period * 0.3}]
set output_min 0.5

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset enters through the reset synchronizer, whose two flops retime its release.
set_false_path -from [get_ports rst_n]
