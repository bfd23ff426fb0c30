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
set cam_period    4000

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port delays count from a virtual copy of the clock in synthesis, where
# every clock is ideal.
create_clock -name port_clock -period $clock_period

# Hold compares two arrivals of the same edge, so period jitter does not
# enter its margin.
set_clock_uncertainty -setup $setup_margin [get_clocks {core_clock port_clock}]
set_clock_uncertainty -hold  $hold_margin  [get_clocks {core_clock port_clock}]

# Camera clock, 250 MHz at most, asynchronous to i_clk. It exists only where
# the camera port does, and carries its own virtual copy for the port delays.
set cam_ports [get_ports -quiet i_cam_clk]
if {[llength $cam_ports] > 0} {
  create_clock -name cam_clock -period $cam_period $cam_ports
  create_clock -name cam_port_clock -period $cam_period
  set_clock_uncertainty -setup $setup_margin [get_clocks {cam_clock cam_port_clock}]
  set_clock_uncertainty -hold  $hold_margin  [get_clocks {cam_clock cam_port_clock}]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

# The same file serves bcy_top and each unit laid out alone, so ports are
# sorted by name rather than listed. A unit without the camera clock port
# carries its camera signals on the core clock, so only a design with that
# port has camera port groups.
set has_cam [expr {[llength $cam_ports] > 0}]
set async_inputs [list]
set reset_inputs [list]
set data_inputs  [list]
set cam_inputs   [list]
set cam_resets   [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "i_clk" || $name eq "i_cam_clk"} {
    continue
  } elseif {[string match {i_det*} $name] || [string match {i_trigger*} $name]} {
    lappend async_inputs $port
  } elseif {[string match {i_rst_n*} $name]} {
    lappend reset_inputs $port
  } elseif {$has_cam && [string match {i_cam_rst_n*} $name]} {
    lappend cam_resets $port
  } elseif {$has_cam && [string match {i_cam_*} $name]} {
    lappend cam_inputs $port
  } else {
    lappend data_inputs $port
  }
}

set cam_outputs  [list]
set data_outputs [list]
foreach port [all_outputs] {
  if {$has_cam && [string match {o_cam_*} [get_full_name $port]]} {
    lappend cam_outputs $port
  } else {
    lappend data_outputs $port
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
set_output_delay -max $output_max {*}$port_clock_args $data_outputs
set_output_delay -min $output_min {*}$port_clock_args $data_outputs

# ----------------------------------------------------------------------------
# Ports between units
# ----------------------------------------------------------------------------

# The default delays let each side of a net between two units spend all but
# 400 ps of the period, so two sides could exceed it together. A unit alone
# therefore takes the maximum delay of each such port from budgets.sdc,
# where the two sides of every net add up to the period. Its inputs are
# driven by the port buffer of the driving unit, and its outputs carry the
# port wires of the reading units. The top has no entry, since its own
# ports meet no unit.
set budget_file [expr {[info exists ::env(BCY_BUDGETS)] ? $::env(BCY_BUDGETS) :
                       [file join [file dirname [info script]] budgets.sdc]}]
source $budget_file
set design [current_design]
if {![catch {get_name $design} design_name]} {
  set design $design_name
}
if {[dict exists $port_budgets $design]} {
  dict for {name budget} [dict get $port_budgets $design] {
    lassign $budget direction delay load
    set ports [get_ports $name]
    if {[llength $ports] == 0} {
      error "budgets.sdc names $design port $name, which does not exist"
    }
    if {$direction eq "input"} {
      set_input_delay -max $delay {*}$port_clock_args $ports
      set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
    } else {
      set_output_delay -max $delay {*}$port_clock_args $ports
      set_load $load $ports
    }
  }
}

if {[llength $cam_inputs] > 0} {
  set_input_delay  -max $input_max  -clock cam_port_clock $cam_inputs
  set_input_delay  -min $input_min  -clock cam_port_clock $cam_inputs
}
if {[llength $cam_outputs] > 0} {
  set_output_delay -max $output_max -clock cam_port_clock $cam_outputs
  set_output_delay -min $output_min -clock cam_port_clock $cam_outputs
}

# Reset is synchronous but has no buffer tree before placement, so it is
# timed only in the layout runs, which set BCY_LAYOUT.
if {[info exists ::env(BCY_LAYOUT)] && [llength $reset_inputs] > 0} {
  set_input_delay -max $input_max {*}$port_clock_args $reset_inputs
  set_input_delay -min $input_min {*}$port_clock_args $reset_inputs
}
if {[info exists ::env(BCY_LAYOUT)] && [llength $cam_resets] > 0} {
  set_input_delay -max $input_max -clock cam_port_clock $cam_resets
  set_input_delay -min $input_min -clock cam_port_clock $cam_resets
}

# Detectors and trigger are asynchronous and enter through two-flop
# synchronizers, so no path from them is timed. Their delays are set only
# so that every port carries a minimum and a maximum.
if {[llength $async_inputs] > 0} {
  set_input_delay  -max $input_max  {*}$port_clock_args $async_inputs
  set_input_delay  -min $input_min  {*}$port_clock_args $async_inputs
  set_false_path -from $async_inputs
}

# ----------------------------------------------------------------------------
# Camera crossings
# ----------------------------------------------------------------------------

# Every other path between the two clocks is a design fault, so the domains
# are not declared asynchronous as a whole and only the crossings below are
# eased. Each crossing gets a maximum delay that leaves out the clock
# latencies, and no hold check, because the two clocks have no phase
# relation.
if {[llength $cam_ports] > 0} {
  # The FIFO lies under u_cam in the top and at the top level of bcy_cam
  # laid out alone, so its cells are looked for in both places.
  proc cam_fifo_cells {names} {
    set patterns [list]
    foreach name $names {
      lappend patterns *u_cam*u_fifo*$name u_fifo*$name
    }
    return [get_cells -quiet -hierarchical $patterns]
  }

  # Gray pointers. A pointer may step once per cycle of its own clock, and
  # the synchronizer must never see two steps at once, so each bit is given
  # at most one core period from its register to the first synchronizer
  # flop. That bounds the skew between the bits to less than one period
  # of either clock, which a false path would leave open.
  set wgray [cam_fifo_cells {wgray_r*}]
  set rgray [cam_fifo_cells {rgray_r*}]
  set core_ptr_meta [cam_fifo_cells {u_core_ptr_sync*meta_r*}]
  set cam_ptr_meta  [cam_fifo_cells {u_cam_ptr_sync*meta_r*}]
  set_max_delay -ignore_clock_latency $clock_period -from $wgray -to $core_ptr_meta
  set_false_path -hold -from $wgray -to $core_ptr_meta
  set_max_delay -ignore_clock_latency $clock_period -from $rgray -to $cam_ptr_meta
  set_false_path -hold -from $rgray -to $cam_ptr_meta

  # Reset hand-shake flags. Each is one bit and is held until the other
  # side acknowledges it, so only the delay into the synchronizer is bounded,
  # to keep the hand-shake within its stated latency.
  set cam_flags  [cam_fifo_cells {cam_ack_r* cam_down_r* cam_seen_r*}]
  set core_flags [cam_fifo_cells {core_req_r* core_down_r* core_seen_r*}]
  set core_flag_meta [cam_fifo_cells {u_core_flag_sync*meta_r*}]
  set cam_flag_meta  [cam_fifo_cells {u_cam_flag_sync*meta_r*}]
  set_max_delay -ignore_clock_latency $clock_period -from $cam_flags -to $core_flag_meta
  set_false_path -hold -from $cam_flags -to $core_flag_meta
  set_max_delay -ignore_clock_latency $clock_period -from $core_flags -to $cam_flag_meta
  set_false_path -hold -from $core_flags -to $cam_flag_meta

  # Record entries. An entry is written one camera edge before its pointer
  # step, and is read only after that step has passed the two-flop
  # synchronizer, so its read path is bounded by the pointer's own bound.
  set ram_entries [cam_fifo_cells {u_ram*mem*}]
  set_max_delay -ignore_clock_latency $clock_period -from $ram_entries -to [get_clocks core_clock]
  set_false_path -hold -from $ram_entries -to [get_clocks core_clock]
}
