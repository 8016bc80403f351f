current_design cpf_top

set clk_name clk
set clk_period 1876
set input_max [expr {$clk_period * 0.25}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.25}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock $clk_name $data_inputs
set_input_delay -min $input_min -clock $clk_name $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# rst_n enters the two-flop synchronizer only, so it has no timed path
set_false_path -from [get_ports rst_n]
