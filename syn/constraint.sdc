set clk_name core_clock
set clk_port_name i_clk
# 575 MHz, asap7 times in picoseconds
set clk_period 1739
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# ports see 30 percent of the period outside the block at the slow corner and none at the fast one
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.3}] -clock $clk_name $non_clock_inputs
set_input_delay -min 0 -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]
