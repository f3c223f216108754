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

# recovery and removal at the asynchronous set and reset pins, in ps at each corner
# A pin tied to a constant has no check. Any other pin without one is counted as untimed.
# The tie cell is looked up on the flat net, because the router may share one between modules.
set ::sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
set tied_pins 0
foreach pin $async_pins {
  set net [[sta::sta_to_db_pin $pin] getNet]
  if {$net eq "NULL"} {
    continue
  }
  foreach term [$net getITerms] {
    if {[$term isOutputSignal] && [string match "TIE*" [[[$term getInst] getMaster] getName]]} {
      incr tied_pins
    }
  }
}
foreach corner $::env(CORNERS) {
  set line "async $corner tied $tied_pins"
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -path_delay $delay -to $async_pins -corner $corner \
      -group_path_count [expr {[llength $async_pins] + 1}] -endpoint_path_count 1]
    set checked 0
    set worst {}
    set total 0.0
    foreach end $ends {
      if {[$end check_role] ne $check} {
        continue
      }
      incr checked
      set slack [get_property $end slack]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    set untimed [expr {[llength $async_pins] - $tied_pins - $checked}]
    if {$worst eq {}} {
      set worst none
    } else {
      set worst [format %.1f $worst]
    }
    append line [format " %s_pins %d %s_untimed %d %s_wns %s %s_tns %.1f" $check $checked $check $untimed \
      $check $worst $check $total]
  }
  puts $report $line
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
