# ASAP7 Liberty time unit is 1 ps

set core_period 2222
set apb_period 1000

set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.05

# clocks
set clock_tree_latency 230

# Until the clock tree is built, port delays count from virtual clocks that carry the ideal
# tree latency, to avoid hold padding on port paths. The layout then times the ports from the
# tree's own arrival at the registers (pnr/port_reference.tcl), which differs by corner.
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name clk_virtual -period $core_period
set_clock_latency $clock_tree_latency [get_clocks clk]
set_clock_latency -source $clock_tree_latency [get_clocks clk_virtual]

set apb_clock_ports [get_ports -quiet pclk]
if {[llength $apb_clock_ports] > 0} {
  create_clock -name pclk -period $apb_period $apb_clock_ports
  create_clock -name pclk_virtual -period $apb_period
  set_clock_latency $clock_tree_latency [get_clocks pclk]
  set_clock_latency -source $clock_tree_latency [get_clocks pclk_virtual]

  # clock crossings
  # The bridge passes its request and acknowledge levels through two-flop synchronizers and its
  # address, write data, write flag, read data and error beside them as bundled data. These are
  # captured two edges after the synchronizer's first stage has taken the level, so every path
  # between the clocks is limited to one period of the capturing clock, clock latency left out,
  # and has no hold check, because the clocks have no phase relation.
  # -ignore_clock_latency stands in for -datapath_only, which the static timer does not take.
  set core_clocks [get_clocks {clk clk_virtual}]
  set apb_clocks [get_clocks {pclk pclk_virtual}]
  set_max_delay -ignore_clock_latency -from $apb_clocks -to $core_clocks $core_period
  set_max_delay -ignore_clock_latency -from $core_clocks -to $apb_clocks $apb_period
  set_false_path -hold -from $apb_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $apb_clocks
}

# Port delays against the core and APB clocks. The further options of the early arrival go
# with input hold and output setup checks, and those of the late one with the other two.
proc set_port_delays {core_clock core_early core_late apb_clock apb_early apb_late} {
  global core_period apb_period input_max_share input_min_share output_max_share output_min_share

  set core_inputs [all_inputs -no_clocks]
  set core_outputs [all_outputs]
  set_input_delay -max [expr {$core_period * $input_max_share}] -clock $core_clock {*}$core_late $core_inputs
  set_input_delay -min [expr {$core_period * $input_min_share}] -clock $core_clock -add_delay {*}$core_early $core_inputs
  set_output_delay -max [expr {$core_period * $output_max_share}] -clock $core_clock {*}$core_early $core_outputs
  set_output_delay -min [expr {$core_period * $output_min_share}] -clock $core_clock -add_delay {*}$core_late $core_outputs

  # APB ports, whose delays replace the core ones
  set apb_inputs [get_ports -quiet {presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]
  set apb_outputs [get_ports -quiet {prdata* pready pslverr}]
  if {[llength [get_ports -quiet pclk]] > 0} {
    set_input_delay -max [expr {$apb_period * $input_max_share}] -clock $apb_clock {*}$apb_late $apb_inputs
    set_input_delay -min [expr {$apb_period * $input_min_share}] -clock $apb_clock -add_delay {*}$apb_early $apb_inputs
    set_output_delay -max [expr {$apb_period * $output_max_share}] -clock $apb_clock {*}$apb_early $apb_outputs
    set_output_delay -min [expr {$apb_period * $output_min_share}] -clock $apb_clock -add_delay {*}$apb_late $apb_outputs
  }
}

set_port_delays clk_virtual {} {} pclk_virtual {} {}

# Below the group the resets come from the reset synchronizers and are timed like any other
# input, with recovery and removal at the registers. The group's own reset ports reach only
# the synchronizers, which take an asynchronous release by design, so these paths are false.
set reset_sync_cells [get_cells -quiet {u_core_reset.* u_apb_reset.*}]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from [get_ports {rst_n presetn}] -to $reset_sync_cells
}
