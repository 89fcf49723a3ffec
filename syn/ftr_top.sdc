# =============================================================================
# ftr_top.sdc
# Clocks and port delays of the top level
# =============================================================================

# clocks, in ps as the ASAP7 libraries count
set clk_period  2604
set pclk_period 10000
create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# =============================================================================
# Register bridge crossing
# =============================================================================

# clk and pclk have no phase relation, and every path between their registers runs through the
# register bridge, whose address, data and response are held while the request or acknowledge passes
# a synchronizer. Each such path is bounded to one clk period without clock latency, so that a held
# word settles well before the strobe that releases it. Asynchronous clock groups would leave these
# paths untimed, and -ignore_clock_latency is the SDC form of a datapath-only bound.
set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to [get_clocks pclk] $clk_period
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]  $clk_period

# Hold is not checked across the crossing, because the edges of the two clocks drift freely.
set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

# port budgets: 30% of the period outside the block at most, none at least
set clk_inputs  [list link_rx_strobe* link_rx_bit* link_rx_phase* link_tx_strobe* link_tx_phase* \
                     s_sample_tvalid s_sample_tdata* s_sample_tuser* s_grant_tvalid s_grant_tdata* \
                     m_sym_tready m_rpt_tready]
set clk_outputs [list link_tx_bit* s_sample_tready s_grant_tready m_sym_tvalid m_sym_tdata* \
                     m_sym_tuser* m_sym_tlast m_rpt_tvalid m_rpt_tdata* ts_* sym_strobe* \
                     minislot_strobe* irq]
set pclk_inputs  [list psel penable pwrite paddr* pwdata* pstrb* pprot*]
set pclk_outputs [list prdata* pready pslverr]

foreach pattern $clk_inputs {
  set_input_delay -clock clk -max [expr {0.3 * $clk_period}] [get_ports $pattern]
  set_input_delay -clock clk -min 0.0 [get_ports $pattern]
}
foreach pattern $clk_outputs {
  set_output_delay -clock clk -max [expr {0.3 * $clk_period}] [get_ports $pattern]
  set_output_delay -clock clk -min 0.0 [get_ports $pattern]
}
foreach pattern $pclk_inputs {
  set_input_delay -clock pclk -max [expr {0.3 * $pclk_period}] [get_ports $pattern]
  set_input_delay -clock pclk -min 0.0 [get_ports $pattern]
}
foreach pattern $pclk_outputs {
  set_output_delay -clock pclk -max [expr {0.3 * $pclk_period}] [get_ports $pattern]
  set_output_delay -clock pclk -min 0.0 [get_ports $pattern]
}

# Resets are left untimed here because they are unbuffered before placement. The layout flow times
# them after the clock tree is built.
