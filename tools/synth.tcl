# =============================================================================
# synth.tcl
# Synthesis and timing summary of one top
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================

# Words are key=value. List values are separated by blanks.
array set opt {
  top      ""
  flists   ""
  files    ""
  libdirs  ""
  params   ""
  libs     ""
  lefs     ""
  dont_use ""
  resets   ""
  keep     ""
  sdc      ""
  out      ""
  stages   ""
  threads  1
  paths    10
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "argument not of the form key=value: $word"
  }
  set key [string range $word 0 [expr {$split - 1}]]
  if {![info exists opt($key)]} {
    error "unknown argument: $key"
  }
  set opt($key) [string range $word [expr {$split + 1}] end]
}
foreach key {top sdc out libs} {
  if {$opt($key) eq ""} {
    error "missing argument: $key"
  }
}
file mkdir $opt(out)

# =============================================================================
# Sources
# =============================================================================

# Nested -F lists count from the folder of their list, -f lists from the run folder.
proc read_flist {path} {
  set base [file dirname $path]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set files {}
  set pending ""
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    foreach word $line {
      if {$pending ne ""} {
        if {$pending eq "-F"} {
          lappend files {*}[read_flist [file join $base $word]]
        } else {
          lappend files {*}[read_flist $word]
        }
        set pending ""
      } elseif {$word eq "-F" || $word eq "-f"} {
        set pending $word
      } else {
        lappend files [file join $base $word]
      }
    }
  }
  return $files
}

set sources {}
set seen [dict create]
set listed {}
foreach flist $opt(flists) {
  lappend listed {*}[read_flist $flist]
}
foreach path [concat $listed $opt(files)] {
  set key [file normalize $path]
  if {![dict exists $seen $key]} {
    dict set seen $key 1
    lappend sources $path
  }
}

# =============================================================================
# Libraries and settings
# =============================================================================

# The first library sets the time unit, so macro libraries come last.
read_liberty $opt(libs)
if {$opt(dont_use) ne ""} {
  set_dont_use -quiet $opt(dont_use)
}
if {$opt(lefs) ne ""} {
  read_lef $opt(lefs)
}

set_thread_count $opt(threads)
set_design_rules -same_polarity
if {$opt(resets) ne ""} {
  set_reset_inputs $opt(resets)
}

# Kept modules stay as they are written, with their own ports, so that each part of a large unit
# can be proved against its own RTL.
if {$opt(keep) ne ""} {
  set_keep_hierarchy -ports {*}$opt(keep)
}

set read_words [list -top $opt(top)]
foreach dir $opt(libdirs) {
  lappend read_words -library_dir $dir
}
foreach param $opt(params) {
  lappend read_words -parameter $param
}
read_rtl {*}$read_words {*}$sources

# =============================================================================
# Build
# =============================================================================

read_sdc $opt(sdc)

# The stage files guide the equivalence checker and leave the netlist as it is.
set build_words [list -removed $opt(out)/removed.txt]
if {$opt(stages) ne ""} {
  lappend build_words -stages $opt(stages)
}
synthesize {*}$build_words

write_netlist $opt(out)/netlist.v
report_results > $opt(out)/results.txt
report_cell_usage -flat > $opt(out)/cells.txt
report_design_area > $opt(out)/area.txt
report_memories > $opt(out)/memories.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt

# =============================================================================
# Timing reports
# =============================================================================

proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

report_checks -path_count $opt(paths) > $opt(out)/timing.txt
report_checks -path_count 1000 -format end -slack_max 0 > $opt(out)/failing.txt

set registers [all_registers -cells]
if {[llength $registers] > 0} {
  report_checks -path_count 4 -from $registers -to $registers > $opt(out)/timing_internal.txt
  report_checks -path_count 4 -to $registers -from [all_inputs -no_clocks] \
    > $opt(out)/timing_inputs.txt
  report_checks -path_count 4 -from $registers -to [all_outputs] > $opt(out)/timing_outputs.txt
}

# paths between clocks
set clock_list [all_clocks]
if {[llength $clock_list] > 1} {
  set crossing_path $opt(out)/timing_crossing.txt
  close [open $crossing_path w]
  foreach launch $clock_list {
    foreach capture $clock_list {
      if {[get_property $launch name] eq [get_property $capture name]} {
        continue
      }
      report_checks -path_count 1000 -format end -from $launch -to $capture >> $crossing_path
      report_checks -path_count 1 -from $launch -to $capture >> $crossing_path
    }
  }
}

# =============================================================================
# Summary line
# =============================================================================

# The slack is taken from the layout estimate, which buffers wide nets such as RAM addresses. The
# reports of report_checks leave those nets unbuffered and read far worse.
set slack 1e30
set start "-"
set end "-"
foreach line [split [read_text $opt(out)/estimate.txt] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to value]} {
    if {$value < $slack} {
      set slack $value
      set start $from
      set end $to
    }
  }
}
if {$slack > 1e29} {
  set slack_text "untimed"
} else {
  set slack_text [format %.1f $slack]
}

set area "-"
regexp {area\s+([0-9.]+)} [read_text $opt(out)/area.txt] -> area

set flops 0
set macros 0
foreach cell $registers {
  if {[get_property $cell is_macro]} {
    incr macros
  } else {
    incr flops
  }
}

set handle [open $opt(out)/summary.txt w]
set cells [llength [get_cells -hierarchical *]]
puts $handle [join [list $opt(top) $cells $flops $macros $area $slack_text $start $end]]
close $handle
