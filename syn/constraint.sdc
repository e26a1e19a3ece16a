set clk_name core_clock
set clk_port_name i_clk
# 575 MHz, asap7 times in picoseconds
set clk_period 1739
set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# Every path between two units that are laid out apart is split at the port, half the period
# on each side by default, so the driver's output budget and the receiver's input budget add up
# to the period. syn/pnr/check_pnr.py refuses a layout whose delays differ from these.
# inputs come from flops on the same clock tree, so they change no earlier than its insertion
# delay plus clock-to-Q, taken as 20 percent of the period; with zero, every input path needs
# hold buffers worth the whole tree latency
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.5}] -clock $clk_name $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.2}] -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.5}] -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]

# connections with a split of their own
set design [current_design]
if {$design == ""} {
  error "constraint.sdc is read with no design loaded"
}
set budget_rows {}
proc port_budget {driver driver_port receiver receiver_port share} {
  lappend ::budget_rows [list $driver $driver_port $receiver $receiver_port $share]
}
proc input_budget {receiver receiver_port share} {
  lappend ::budget_rows [list {} {} $receiver $receiver_port $share]
}
proc budget_ports {name} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    error "budgets.tcl names port $name, which [current_design] does not have"
  }
  return $ports
}
source $::env(HT_SYN_DIR)/budgets.tcl

foreach row $budget_rows {
  lassign $row driver driver_port receiver receiver_port share
  if {$receiver == $design} {
    set_input_delay -max [expr {$clk_period * $share}] -clock $clk_name \
      [budget_ports $receiver_port]
  }
  # a block pin gets no delay in its parent, which times through the block's model
  if {$driver == $design && [string first / $driver_port] < 0} {
    set_output_delay -max [expr {$clk_period * (1 - $share)}] -clock $clk_name \
      [budget_ports $driver_port]
  }
}
