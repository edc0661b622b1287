# =============================================================================
# kkp_signoff.tcl : sign-off figures of a routed unit
# =============================================================================

# Runs after the final report with the routed design and its parasitics
# loaded, and writes one line per figure into 6_kkp_signoff.rpt.

set signoff_file [file join $::env(REPORTS_DIR) 6_kkp_signoff.rpt]
set signoff [open $signoff_file w]

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
# A corner with no constrained path is written as "none" so that the table
# script refuses it.
proc kkp_worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
               -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  set worst 1e30
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return [format "%.1f" $worst]
}

# Earliest and latest arrival of clk at the register clock pins, the range in
# which the clock of the unit's port delays lies
proc kkp_clock_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9]+\.[0-9]+)\s+(-?[0-9]+\.[0-9]+)\s+latency$} $text -> early late]} {
    return none
  }
  return "$early $late"
}

foreach corner $::env(CORNERS) {
  puts $signoff "setup_slack $corner [kkp_worst_slack $corner max]"
  puts $signoff "hold_slack $corner [kkp_worst_slack $corner min]"
  puts $signoff "clock_latency $corner [kkp_clock_latency $corner]"
}

# -----------------------------------------------------------------------------
# Cells, area and utilization
# -----------------------------------------------------------------------------
# Fillers, taps and other physical-only cells are left out of the count.
set block [ord::get_db_block]
set cells 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $signoff "cells $cells"
puts $signoff [format "cell_area %.1f" $cell_area]
puts $signoff [format "core_area %.1f" $core_area]
puts $signoff [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal or clock net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"

close $signoff
