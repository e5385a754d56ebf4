# Synthesis constraints of abq_top: the block's own, with the register margin held back

source $::env(DESIGN_DIR)/abq.sdc

# Synthesis and its timing report must leave 15% of the period for placement
# and wiring, so that margin is taken off every setup check as uncertainty.
# It applies to port paths as well, which is stricter than their budgets. The
# clock period stays 2604 ps, and layout reads abq.sdc without the margin.
set setup_margin [expr {0.15 * $clk_period}]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
