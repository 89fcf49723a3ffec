# =============================================================================
# unit_report.tcl
# Summary of one routed unit for make pnr
# =============================================================================

set block [ord::get_db_block]
set summary_path $::env(REPORTS_DIR)/unit_summary.txt

# =============================================================================
# Cells and macros
# =============================================================================

set physical_masters {}
foreach master [find_physical_only_masters] {
  if {[catch {$master getName} name]} {
    set name $master
  }
  lappend physical_masters $name
}

set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is an open.
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# The router writes one entry per violation, and an empty file when there is none.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set drc [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
} else {
  set drc missing
}

# =============================================================================
# Timing per corner
# =============================================================================

set lines [list \
  "cells $cells" \
  "macros $macros" \
  "signal_nets $signal_nets" \
  "unrouted $unrouted" \
  "drc $drc"]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  lappend lines [format "setup_%s %.1f" $corner $setup]
  lappend lines [format "hold_%s %.1f" $corner $hold]
}

# The read address reaches the RAM tiles through the live value table of each one-read one-write
# array, so the worst setup slack at the tiles' address and enable pins is given on its own.
set ram_pins {}
set ram_found [expr {![catch {
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set pin_name [[$iterm getMTerm] getName]
      if {[string match addr_in* $pin_name] || $pin_name in {ce_in we_in}} {
        lappend ram_pins [get_pins -quiet "[$inst getName]/$pin_name"]
      }
    }
  }
}]}]

foreach corner $::env(CORNERS) {
  set ram_slack none
  if {!$ram_found} {
    set ram_slack unknown
  } elseif {[llength $ram_pins] > 0} {
    if {[catch {
      set paths [find_timing_paths -to $ram_pins -path_delay max -corner $corner]
      set ram_slack [format %.1f [get_property [lindex $paths 0] slack]]
    }]} {
      set ram_slack unknown
    }
  }
  lappend lines "ram_pin_setup_$corner $ram_slack"
}

# port delays, minimum and maximum
set delay_report $::env(REPORTS_DIR)/unit_port_delays.txt
check_setup -verbose -no_input_delay -no_output_delay > $delay_report
set handle [open $delay_report r]
set delay_text [string trim [read $handle]]
close $handle
lappend lines "port_delay_lines [llength [split $delay_text "\n"]]"

set handle [open $summary_path w]
puts $handle [join $lines "\n"]
close $handle
puts "unit_report: [join $lines {, }]"
