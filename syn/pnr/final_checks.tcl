# Runs after the final report, with the extracted parasitics loaded.

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_final_checks.rpt w]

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
puts $report "drc_violations [regexp -all -line {^violation type:} [read $handle]]"
close $handle

# slack in ps at each corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# earliest and latest arrival of each clock at its registers, in ps at each corner
foreach corner $::env(CORNERS) {
  foreach clock [get_clocks -quiet {clk pclk}] {
    sta::redirect_string_begin
    report_clock_latency -clock $clock -corner $corner
    set text [sta::redirect_string_end]
    if {![regexp {\n\s*([-0-9.]+)\s+([-0-9.]+) latency} $text -> early late]} {
      error "no latency of [get_name $clock] at $corner"
    }
    puts $report [format "latency %s %s %.1f %.1f" $corner [get_name $clock] $early $late]
  }
}

close $report
