set clk_name core_clock
set clk_port_name i_clk
# 575 MHz, asap7 times in picoseconds
set clk_period 1739
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# Every path between two units that are laid out apart is split at the port, half the period
# on each side, so the driver's output budget and the receiver's input budget add up to the
# period. syn/pnr/check_pnr.py refuses a layout whose two maximum delays add up to less.
# inputs come from flops on the same clock tree, so they change no earlier than its insertion
# delay plus clock-to-Q, taken as 20 percent of the period; with zero, every input path needs
# hold buffers worth the whole tree latency
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.5}] -clock $clk_name $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.2}] -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.5}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]
