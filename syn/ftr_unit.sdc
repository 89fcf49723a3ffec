# =============================================================================
# ftr_unit.sdc
# Clocks and port budgets of one unit alone
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries.

# clocks
set clk_period  2604
set pclk_period 10000
create_clock -name clk -period $clk_period [get_ports clk]

# register port, present on ftr_rpt only
set pclk_inputs  [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set pclk_outputs [get_ports -quiet {prdata* pready pslverr}]
set resets       [get_ports -quiet {rst_n presetn}]

if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # The register bridge holds address, data and response while its request or acknowledge passes a
  # synchronizer. Paths between clk and pclk registers are bounded to one clk period without clock
  # latency, so that a held word settles before the strobe that releases it, and hold is not
  # checked there because the two clocks drift freely. -ignore_clock_latency is the SDC form of a
  # datapath-only bound.
  set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to [get_clocks pclk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]  $clk_period
  set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]

  set_input_delay  -clock pclk -max [expr {0.3 * $pclk_period}] $pclk_inputs
  set_input_delay  -clock pclk -min 0.0 $pclk_inputs
  set_output_delay -clock pclk -max [expr {0.3 * $pclk_period}] $pclk_outputs
  set_output_delay -clock pclk -min 0.0 $pclk_outputs
}

# unit ports: 30% of the period outside the unit, as at the top level
set clk_inputs [all_inputs -no_clocks]
foreach port [concat $pclk_inputs $resets] {
  set clk_inputs [delete_from_list $clk_inputs $port]
}
set clk_outputs [all_outputs]
foreach port $pclk_outputs {
  set clk_outputs [delete_from_list $clk_outputs $port]
}

set_input_delay  -clock clk -max [expr {0.3 * $clk_period}] $clk_inputs
set_input_delay  -clock clk -min 0.0 $clk_inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min 0.0 $clk_outputs

# Resets stay untimed, because they are unbuffered before placement.
