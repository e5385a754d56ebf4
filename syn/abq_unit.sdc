# Timing constraints of one unit laid out as its own top (ASAP7 Liberty time unit: ps)

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# A path between two units is split at the port: the sending unit has the
# first half of the period and the receiving unit the second. For hold, a
# border gets 2% of the period (52 ps): the receiving unit assumes no data
# change earlier than that after the edge, and the sending unit holds its
# outputs at least that long (a negative minimum output delay). The block's
# own 5% would take a hold buffer on nearly every output of a small unit.
set in_max [expr {0.50 * $clk_period}]
set in_min [expr {0.02 * $clk_period}]
set out_max [expr {0.50 * $clk_period}]
set out_min [expr {-0.02 * $clk_period}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max $data_outputs
set_output_delay -clock clk -min $out_min $data_outputs

# The reset comes from the block's port, with that port's budget
set reset_max [expr {0.20 * $clk_period}]
set reset_min [expr {0.05 * $clk_period}]
set_input_delay -clock clk -max $reset_max [get_ports rst_n]
set_input_delay -clock clk -min $reset_min [get_ports rst_n]
