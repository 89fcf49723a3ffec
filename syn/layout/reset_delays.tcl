# =============================================================================
# reset_delays.tcl
# Port delays of the reset inputs after placement
# =============================================================================

# rst_n on clk, presetn on pclk, with the 30% budget of every other port
set reset_clocks {rst_n clk presetn pclk}

foreach {port_name clock_name} $reset_clocks {
  set port [get_ports -quiet $port_name]
  set clock [get_clocks -quiet $clock_name]
  if {[llength $port] == 0 || [llength $clock] == 0} {
    continue
  }
  set period [get_property $clock period]
  set_input_delay -clock $clock -max [expr {0.3 * $period}] $port
  set_input_delay -clock $clock -min 0.0 $port
  puts "reset_delays: $port_name timed on $clock_name"
}
