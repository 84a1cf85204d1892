# ============================================================================
# figures.tcl : final timing, area and routing figures of a layout
# ============================================================================

# Written after the final report, on its extracted parasitics, to
# 6_figures.rpt as one "name [corner] value" line per figure

set figures_block [ord::get_db_block]
set figures_dbu   [$figures_block getDbUnitsPerMicron]
set figures_file  [open $::env(REPORTS_DIR)/6_figures.rpt w]

proc figures_put {channel name value} {
  puts $channel [format "%-16s %s" $name $value]
}

# ============================================================================
# Timing by corner
# ============================================================================
foreach figures_corner $::env(CORNERS) {
  figures_put $figures_file "setup_ws" \
    [format "%s %.2f" $figures_corner [worst_slack -max -corner $figures_corner]]
  figures_put $figures_file "setup_tns" \
    [format "%s %.2f" $figures_corner [total_negative_slack -max -corner $figures_corner]]
  figures_put $figures_file "hold_ws" \
    [format "%s %.2f" $figures_corner [worst_slack -min -corner $figures_corner]]
  figures_put $figures_file "hold_tns" \
    [format "%s %.2f" $figures_corner [total_negative_slack -min -corner $figures_corner]]
}

# ============================================================================
# Cells and area
# ============================================================================
# Fill and decap cells (CORE SPACER) count as neither cells nor area, taps
# and end caps as physical cells with area
set figures_cells    0
set figures_macros   0
set figures_physical 0
set figures_area     0.0
foreach figures_inst [$figures_block getInsts] {
  set figures_master [$figures_inst getMaster]
  if {[$figures_master isFiller]} {
    continue
  }
  set figures_area [expr {$figures_area + double([$figures_master getWidth]) \
                          * [$figures_master getHeight] / $figures_dbu / $figures_dbu}]
  if {[$figures_master isBlock]} {
    incr figures_macros
  } elseif {[$figures_master isEndCap] || [$figures_master getType] eq "CORE_WELLTAP"} {
    incr figures_physical
  } else {
    incr figures_cells
  }
}

set figures_core [$figures_block getCoreArea]
set figures_core_area [expr {double([$figures_core dx]) * [$figures_core dy] \
                             / $figures_dbu / $figures_dbu}]

figures_put $figures_file "core_area" [format "%.1f" $figures_core_area]
figures_put $figures_file "cell_area" [format "%.1f" $figures_area]
figures_put $figures_file "utilization" \
  [format "%.1f" [expr {100.0 * $figures_area / $figures_core_area}]]
figures_put $figures_file "cells" $figures_cells
figures_put $figures_file "macros" $figures_macros
figures_put $figures_file "tap_cells" $figures_physical

# ============================================================================
# Routing
# ============================================================================
# A signal net with two or more pins and no wire is unrouted
set figures_nets     0
set figures_unrouted 0
foreach figures_net [$figures_block getNets] {
  if {[$figures_net isSpecial] || [$figures_net getSigType] in {POWER GROUND}} {
    continue
  }
  set figures_pins [expr {[llength [$figures_net getITerms]] \
                          + [llength [$figures_net getBTerms]]}]
  if {$figures_pins < 2} {
    continue
  }
  incr figures_nets
  if {[$figures_net getWire] eq "NULL"} {
    incr figures_unrouted
  }
}
figures_put $figures_file "routed_nets" $figures_nets
figures_put $figures_file "unrouted_nets" $figures_unrouted

# Violations left by the detailed router, as markers in the design. A
# missing category is written as such, so that the report script fails.
set figures_drc [$figures_block findMarkerCategory "DRC"]
if {$figures_drc eq "NULL"} {
  figures_put $figures_file "drc_violations" "missing"
} else {
  figures_put $figures_file "drc_violations" [$figures_drc getMarkerCount]
}
foreach figures_category [$figures_block getMarkerCategories] {
  figures_put $figures_file "marker_category" \
    "[$figures_category getName] [$figures_category getMarkerCount]"
}

close $figures_file
