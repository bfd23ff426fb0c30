# ============================================================================
# constraints.sdc : clock and port timing of the top and units
# ============================================================================

set clock_period  1739
set setup_margin  40
set hold_margin   15
set input_max     400
set input_min     50
set output_max    400
set output_min    50

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port delays count from a virtual copy of the clock in synthesis, where
# every clock is ideal.
create_clock -name port_clock -period $clock_period

# Hold compares two arrivals of the same edge, so period jitter does not
# enter its margin.
set_clock_uncertainty -setup $setup_margin [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold  $hold_margin  [get_clocks {core_clock port_clock}]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

# The same file serves bcy_top and each unit laid out alone, so ports are
# sorted by name rather than listed.
set async_inputs [list]
set reset_inputs [list]
set data_inputs  [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "i_clk"} {
    continue
  } elseif {[string match {i_det*} $name] || [string match {i_trigger*} $name]} {
    lappend async_inputs $port
  } elseif {[string match {i_rst_n*} $name]} {
    lappend reset_inputs $port
  } else {
    lappend data_inputs $port
  }
}

# ----------------------------------------------------------------------------
# Port reference
# ----------------------------------------------------------------------------

# The registers beyond a unit's ports sit on the same clock tree, so in the
# layout runs the port delays count from the clock pin of one of the unit's
# own registers. The port clock then takes the tree's own arrival at each
# corner, where a fixed latency would keep that of one corner only. The
# register is the first by name, macros left out.
set port_clock_args [list -clock port_clock]
if {[info exists ::env(BCY_LAYOUT)]} {
  set tree_pins [list]
  foreach pin [all_registers -clock core_clock -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match {DFF*} [get_property $cell ref_name]]} {
      lappend tree_pins [get_full_name $pin]
    }
  }
  set tree_pin [lindex [lsort $tree_pins] 0]
  set port_clock_args [list -clock core_clock -reference_pin [get_pins $tree_pin]]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set_input_delay  -max $input_max  {*}$port_clock_args $data_inputs
set_input_delay  -min $input_min  {*}$port_clock_args $data_inputs
set_output_delay -max $output_max {*}$port_clock_args [all_outputs]
set_output_delay -min $output_min {*}$port_clock_args [all_outputs]

# Reset is synchronous but has no buffer tree before placement, so it is
# timed only in the layout runs, which set BCY_LAYOUT.
if {[info exists ::env(BCY_LAYOUT)] && [llength $reset_inputs] > 0} {
  set_input_delay -max $input_max {*}$port_clock_args $reset_inputs
  set_input_delay -min $input_min {*}$port_clock_args $reset_inputs
}

# Detectors and trigger are asynchronous and enter through two-flop
# synchronizers, so no path from them is timed. Their delays are set only
# so that every port carries a minimum and a maximum.
if {[llength $async_inputs] > 0} {
  set_input_delay  -max $input_max  {*}$port_clock_args $async_inputs
  set_input_delay  -min $input_min  {*}$port_clock_args $async_inputs
  set_false_path -from $async_inputs
}
