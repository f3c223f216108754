# Runs after the final report, with the extracted parasitics loaded.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/6_layout_checks.rpt w]

proc um2 {width height dbu} {
  expr {double($width) * $height / $dbu / $dbu}
}

# cells and area
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type]
      || [string match "ENDCAP*" $type]} {
    continue
  }
  set area [um2 [$master getWidth] [$master getHeight] $dbu]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [um2 [$core dx] [$core dy] $dbu]
puts $report "top $::env(DESIGN_NAME)"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# A net with two or more pins and no wire is open.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# rule check of the finished layout
set drc_file $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $drc_file
set handle [open $drc_file]
set violations [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle
puts $report "drc_violations $violations"

# slack in ps at each corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

close $report
