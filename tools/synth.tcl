# settings come from the environment, see tools.mk
proc file_list_words {path} {
  set folder [file dirname $path]
  set handle [open $path]
  set words [regexp -all -inline {\S+} [read $handle]]
  close $handle
  set result {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F"} {
      incr index
      lappend result {*}[file_list_words [file join $folder [lindex $words $index]]]
    } elseif {[string match "-G*" $word] || [string match "+define+*" $word]} {
      lappend result $word
    } else {
      lappend result [file join $folder $word]
    }
  }
  return $result
}

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

set files {}
set options {}
foreach word [concat [file_list_words $::env(SYNTH_FILELIST)] $::env(SYNTH_EXTRA)] {
  if {[string match "-G*" $word]} {
    lappend options -parameter [string range $word 2 end]
  } elseif {[string match "+define+*" $word]} {
    lappend options -define [string range $word 8 end]
  } else {
    lappend files $word
  }
}

# libraries, macros last
foreach library $::env(SYNTH_LIBS) {
  read_liberty $library
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)
set_reset_inputs $::env(SYNTH_RESETS)
set_design_rules -same_polarity

# design
read_rtl -top $top {*}$options {*}$files
if {[info exists ::env(SYNTH_KEEP)] && [llength $::env(SYNTH_KEEP)] > 0} {
  set_keep_hierarchy -in_place $::env(SYNTH_KEEP)
}
link_design $top
read_sdc $::env(SYNTH_SDC)

# Buffer trees of nets with four or more register or macro data pins are built here rather than
# left to layout, so that report_checks and worst_slack time them.
# The build aims at 0.9 of the period and the reports time the full period. At an aim of 1 the
# tool spends all time to spare on area against its own layout estimate, which left the reported
# paths of the group, whose wires are estimated from its whole die, up to 300 ps short. The group
# aims at 0.85, because at 0.9 its worst path inside a channel moved by some 50 ps from one small
# change of the RTL to the next and fell 34.6 ps short.
set aim [expr {$top eq "lbn_group" ? 0.85 : 0.9}]
set_layout_estimate -figures [list pin_trees 4 aim $aim]

synthesize -stages $out/stages
write_netlist $out/$top.v

# reports
report_cell_usage
report_design_area
report_checks -path_count 5

set cells 0
set macros 0
set area 0.0
foreach cell [get_cells *] {
  if {[get_property $cell is_memory]} {
    incr macros
  } else {
    incr cells
    set area [expr {$area + [get_property $cell area]}]
  }
}
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells $cells"
puts $summary "cell_area_um2 [format %.1f $area]"
puts $summary "macros $macros"
puts $summary "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
close $summary
