# Input hold and output setup count from the flip-flop that the clock reaches first, and the
# other port checks from the one it reaches last, so that each corner checks the ports with
# its own tree. Before the tree every flip-flop has the ideal latency of the SDC. Macros are
# left out, because the tree reaches them over 100 ps before any flip-flop of the channel.
proc clock_reach_pins {clock} {
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    if {[string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      set pins([get_full_name $pin]) $pin
    }
  }
  if {[array size pins] == 0} {
    error "no flip-flop of [get_name $clock] to time the ports from"
  }

  # first by name among equal arrivals
  set early {}
  set late {}
  foreach name [lsort [array names pins]] {
    set pin $pins($name)
    set soonest [get_property $pin arrival_min_rise]
    set last [get_property $pin arrival_max_rise]
    if {$early eq {} || $soonest < $early_time} {
      set early $pin
      set early_time $soonest
    }
    if {$late eq {} || $last > $late_time} {
      set late $pin
      set late_time $last
    }
  }
  return [list $early $late]
}

# Later stages read only the SDC that the flow writes, which holds no procedures or
# variables, so the port delays of syn/lbn.sdc are kept beside it.
set port_delay_file $::env(RESULTS_DIR)/port_delays.tcl
if {[llength [info procs set_port_delays]] > 0} {
  regexp {global ([^\n]+)} [info body set_port_delays] -> names
  set handle [open $port_delay_file w]
  foreach name $names {
    puts $handle [list set ::$name [set ::$name]]
  }
  puts $handle [list proc set_port_delays [info args set_port_delays] [info body set_port_delays]]
  close $handle
} else {
  source $port_delay_file
}

set port_references {}
foreach name {clk pclk} {
  set clock [get_clocks -quiet $name]
  set early {}
  set late {}
  if {[llength $clock] > 0 && [llength [get_ports -quiet $name]] > 0} {
    lassign [clock_reach_pins $clock] early_pin late_pin
    set early [list -reference_pin $early_pin]
    set late [list -reference_pin $late_pin]
    puts "ports of $name count from [get_full_name $early_pin] and [get_full_name $late_pin]"
  }
  lappend port_references $name $early $late
}

# A delay of another reference pin would stay beside the new one.
foreach clock [all_clocks] {
  unset_input_delay -clock $clock [all_inputs -no_clocks]
  unset_output_delay -clock $clock [all_outputs]
}
set_port_delays {*}$port_references
