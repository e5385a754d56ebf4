# Timing constraints of abq_top (ASAP7 Liberty time unit: ps)

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Input budgets
# The delay-line latches and the reset register sit beside the block on clk,
# so their outputs come early; the buses arrive through an interconnect.
set near_max [expr {0.20 * $clk_period}]
set near_min [expr {0.05 * $clk_period}]
set bus_max [expr {0.40 * $clk_period}]
set bus_min [expr {0.05 * $clk_period}]

set near_inputs [get_ports {rst_n lat_therm* lat_hit*}]
set bus_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot* \
  m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid}]

set_input_delay -clock clk -max $near_max $near_inputs
set_input_delay -clock clk -min $near_min $near_inputs
set_input_delay -clock clk -max $bus_max $bus_inputs
set_input_delay -clock clk -min $bus_min $bus_inputs

# Output budgets
set out_max [expr {0.40 * $clk_period}]
set out_min 0

set bus_outputs [get_ports {prdata* pready pslverr \
  m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awcache* \
  m_axi_awprot* m_axi_awvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready}]
set side_outputs [get_ports {dco_word* dco_strobe irq}]

set_output_delay -clock clk -max $out_max $bus_outputs
set_output_delay -clock clk -min $out_min $bus_outputs
set_output_delay -clock clk -max $out_max $side_outputs
set_output_delay -clock clk -min $out_min $side_outputs

# The gate ports drive the external delay lines, which sit beside the block on
# clk like the latches, so they get the latches' budget mirrored: a code must
# arrive 20% of the period before the edge that takes it and hold 5% past it.
set line_max [expr {0.20 * $clk_period}]
set line_min [expr {-0.05 * $clk_period}]

set line_outputs [get_ports {gate_valid* gate_code* gate_width*}]

set_output_delay -clock clk -max $line_max $line_outputs
set_output_delay -clock clk -min $line_min $line_outputs
