# =============================================================================
# hold_repair.tcl
# Hold repair past the default buffer limit after clock tree synthesis
# =============================================================================

# A unit laid out alone times its input ports from a minimum delay of 0, while its clock reaches the
# registers 300 to 500 ps later, so every input bit needs a chain of hold buffers. The default limit
# of 20% of the instances stopped that repair in ftr_grant, so the limit is raised here. A unit with
# no hold violation left after the flow's own repair is not changed.
set hold_endpoints [sta::endpoint_violation_count min]
if {$hold_endpoints > 0} {
  puts "hold_repair: $hold_endpoints endpoints still miss hold"
  repair_timing -hold -setup_margin 0 -hold_margin 0 -max_buffer_percent 60 -verbose
  detailed_placement
  check_placement -verbose
}
