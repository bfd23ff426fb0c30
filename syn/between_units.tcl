# ============================================================================
# between_units.tcl : timing between the routed units of bcy_top
# ============================================================================

set top_netlist  $::env(BETWEEN_TOP)
set pnr_dir      $::env(BETWEEN_PNR)
set out_dir      $::env(BETWEEN_OUT)
set sdc_file     $::env(BETWEEN_SDC)
set align_limit  0.05
set start_time   [clock seconds]

file mkdir $out_dir
set summary [open $out_dir/summary.txt w]
set failures [list]

proc note {line} {
  puts $::summary $line
  puts $line
}

# ----------------------------------------------------------------------------
# Units and their layouts
# ----------------------------------------------------------------------------

# A unit counts as laid out once its layout run has finished and left the
# routed netlist, its parasitics and its constraints.
set instances [list]
set top_channel [open $top_netlist r]
foreach line [split [read $top_channel] "\n"] {
  if {[regexp {^\s+(bcy_\w+)\s+(u_\w+)\s*\($} $line -> module instance]} {
    lappend instances [list $instance $module]
  }
}
close $top_channel

set placed  [dict create]
set missing [dict create]
foreach entry $instances {
  lassign $entry instance module
  set unit [string range $module 4 end]
  set results $pnr_dir/$unit/results/asap7/$module/base
  set absent [list]
  foreach file [list $pnr_dir/$unit/done $results/6_final.v $results/6_final.spef $results/6_final.sdc] {
    if {![file exists $file]} {
      lappend absent [file tail $file]
    }
  }
  if {[llength $absent] == 0} {
    dict set placed $instance $results
  } else {
    dict set missing $instance "$module, [join $absent {, }] missing"
  }
}

# ----------------------------------------------------------------------------
# Libraries and netlists
# ----------------------------------------------------------------------------

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(BETWEEN_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

dict for {instance results} $placed {
  read_verilog $results/6_final.v
}
read_verilog $top_netlist
link_design bcy_top

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# Period and margins are those of the unit constraints, read from the same
# file, whose port and camera constraints do not apply here.
set sdc_channel [open $sdc_file r]
set sdc_text [read $sdc_channel]
close $sdc_channel
foreach name {clock_period setup_margin hold_margin} {
  regexp "\nset\\s+$name\\s+(\\S+)" $sdc_text -> $name
}

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_margin [get_clocks core_clock]
set_clock_uncertainty -hold  $hold_margin  [get_clocks core_clock]
set_propagated_clock [get_clocks core_clock]

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------

dict for {instance results} $placed {
  read_spef -path $instance $results/6_final.spef
}

# The top has no layout, so each of its nets joins the port wires of the
# units by a resistor of 1 mohm. Without it the units' port wires are cut
# off from the nets that they drive, and lose their resistance.
set top_spef [open $out_dir/top.spef w]
puts $top_spef "*SPEF \"ieee 1481-1999\"\n*DESIGN \"bcy_top\"\n*DATE \"\"\n*VENDOR \"\"\n*PROGRAM \"\"\n*VERSION \"\""
puts $top_spef "*DESIGN_FLOW \"NAME_SCOPE LOCAL\" \"PIN_CAP NONE\"\n*DIVIDER /\n*DELIMITER :\n*BUS_DELIMITER \[\]"
puts $top_spef "*T_UNIT 1 NS\n*C_UNIT 1 PF\n*R_UNIT 1 OHM\n*L_UNIT 1 HENRY\n"

set links [dict create]
foreach net [get_nets *] {
  set driver ""
  set loads [list]
  foreach port [get_ports -quiet -of_objects $net] {
    set name [get_full_name $port]
    if {[get_property $port direction] eq "input"} {
      set driver [list $name "*P $name I"]
    } else {
      lappend loads [list $name "*P $name O"]
    }
  }
  set units [list]
  foreach pin [get_pins -quiet -of_objects $net] {
    set name [get_full_name $pin]
    set instance [lindex [split $name /] 0]
    lappend units $instance
    if {[get_property $pin is_hierarchical] && ![dict exists $placed $instance]} {
      continue
    }
    set node [string replace $name [string length $instance] [string length $instance] :]
    if {[get_property $pin direction] eq "output"} {
      set driver [list $node "*I $node O"]
    } else {
      lappend loads [list $node "*I $node I"]
    }
  }

  # Units joined by the net, for the report of those not timed
  foreach instance [lsort -unique $units] {
    foreach other [lsort -unique $units] {
      if {$instance ne $other} {
        dict set links $instance $other 1
      }
    }
  }

  if {$driver eq "" || [llength $loads] == 0} {
    continue
  }
  puts $top_spef "*D_NET [get_full_name $net] 0\n*CONN\n[lindex $driver 1]"
  foreach load $loads {
    puts $top_spef [lindex $load 1]
  }
  puts $top_spef "*RES"
  set index 0
  foreach load $loads {
    puts $top_spef "[incr index] [lindex $driver 0] [lindex $load 0] 0.001"
  }
  puts $top_spef "*END\n"
}
close $top_spef
read_spef $out_dir/top.spef

# ----------------------------------------------------------------------------
# Top clock tree
# ----------------------------------------------------------------------------

# Rising arrival of core_clock at a pin, early and late, at one corner
proc clock_arrival {pin corner} {
  with_output_to_variable text {
    report_arrival -scene $corner -digits 3 $pin
  }
  if {![regexp {\(core_clock \^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late]} {
    error "no clock arrival at [get_full_name $pin] in $corner"
  }
  return [list $early $late]
}

# Each unit's port delays count from its own reference register, the pin
# that its layout run named in -reference_pin. The top tree must deliver
# the clock to every unit so that these registers see it together, at
# each corner and on both sides. It is modelled as a delay on the wire from
# i_clk to each unit's tree root, which keeps the units' own trees as laid.
set reference [dict create]
dict for {instance results} $placed {
  set sdc_channel [open $results/6_final.sdc r]
  set unit_sdc [read $sdc_channel]
  close $sdc_channel
  if {![regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $unit_sdc -> pin_name]} {
    error "$results/6_final.sdc names no reference pin"
  }
  dict set reference $instance [get_pins $instance/$pin_name]
}

set roots [dict create]
dict for {instance pin} $reference {
  dict set roots $instance [get_pins -of_objects [get_nets $instance/i_clk] -filter "is_hierarchical == 0"]
}

set arrival [dict create]
foreach corner {WC BC} {
  dict for {instance pin} $reference {
    dict set arrival $corner $instance [clock_arrival $pin $corner]
  }
}

# The target is the latest early arrival, and the latest late arrival but
# no closer to the early one than the widest early-to-late spread of any
# unit. A narrower target would need an early delay above the late one on
# the wire to that unit's tree, which the timer does not keep.
set target [dict create]
foreach corner {WC BC} {
  set early -1e9
  set late  -1e9
  set spread 0
  dict for {instance times} [dict get $arrival $corner] {
    lassign $times first last
    set early  [expr {max($early, $first)}]
    set late   [expr {max($late, $last)}]
    set spread [expr {max($spread, $last - $first)}]
  }
  dict set target $corner 0 $early
  dict set target $corner 1 [expr {max($late, $early + $spread)}]
}

# The delay on each wire changes the slew at the tree root, and with it the
# tree's own delay, so the wire delays are set again from the arrivals they
# give until every reference register is within the limit.
set wire_delay [dict create]
foreach corner {WC BC} {
  dict for {instance root_pins} $roots {
    set times [dict get $arrival $corner $instance]
    foreach root $root_pins {
      set wire [clock_arrival $root $corner]
      foreach side {0 1} {
        set offset [expr {[dict get $target $corner $side] - [lindex $times $side]}]
        dict set wire_delay $corner $instance $root $side [expr {[lindex $wire $side] + $offset}]
      }
    }
  }
}

proc apply_wire_delays {} {
  dict for {corner instances} $::wire_delay {
    dict for {instance roots} $instances {
      dict for {root sides} $roots {
        foreach side {0 1} flag {-min -max} {
          set_assigned_delay -net -corner $corner $flag -from [get_ports i_clk] \
            -to [get_pins $root] [dict get $sides $side]
        }
      }
    }
  }
}

set align_passes 4
for {set pass 0} {$pass < $align_passes} {incr pass} {
  apply_wire_delays
  set worst_residue 0
  foreach corner {WC BC} {
    dict for {instance pin} $reference {
      set after [clock_arrival $pin $corner]
      foreach side {0 1} {
        set residue [expr {[dict get $target $corner $side] - [lindex $after $side]}]
        set worst_residue [expr {max($worst_residue, abs($residue))}]
        dict for {root sides} [dict get $wire_delay $corner $instance] {
          dict set wire_delay $corner $instance $root $side \
            [expr {[dict get $sides $side] + $residue}]
        }
      }
    }
  }
  if {$worst_residue <= $align_limit} {
    break
  }
}

# ----------------------------------------------------------------------------
# Alignment check
# ----------------------------------------------------------------------------

note "Paths between units of bcy_top"
note ""
note "Reference registers (ps): own tree from i_clk, top tree delay, arrival"
note [format "%-12s %-6s %9s %9s %9s %9s %9s %9s  %s" instance corner \
        tree_min tree_max top_min top_max at_min at_max pin]
foreach corner {WC BC} {
  dict for {instance pin} $reference {
    set before [dict get $arrival $corner $instance]
    set after  [clock_arrival $pin $corner]
    set offsets [list]
    foreach side {0 1} {
      set expected [dict get $target $corner $side]
      lappend offsets [expr {$expected - [lindex $before $side]}]
      if {abs([lindex $after $side] - $expected) > $align_limit} {
        lappend failures "$instance reference register not aligned at $corner"
      }
    }
    note [format "%-12s %-6s %9.2f %9.2f %9.2f %9.2f %9.2f %9.2f  %s" $instance $corner \
            {*}$before {*}$offsets {*}$after [get_full_name $pin]]
  }
}

# ----------------------------------------------------------------------------
# Pairs of units
# ----------------------------------------------------------------------------

set starts [dict create]
foreach pin [all_registers -clock_pins] {
  dict lappend starts [lindex [split [get_full_name $pin] /] 0] $pin
}
set ends [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend ends [lindex [split [get_full_name $pin] /] 0] $pin
}

set path_file $out_dir/paths.txt
close [open $path_file w]

note ""
note "Worst path per pair of units (ps): BC hold, WC setup"
note [format "%-12s %-12s %10s %10s  %s" from to bc_hold wc_setup "worst hold path"]
set timed 0
# A path that leaves a unit and comes back to it through others is listed
# under that unit twice.
foreach source_unit [lsort [dict keys $starts]] {
  set source_pins [dict get $starts $source_unit]
  foreach sink_unit [lsort [dict keys $ends]] {
    set sink_pins [dict get $ends $sink_unit]
    set filter [list -from $source_pins -to $sink_pins]
    if {$source_unit eq $sink_unit} {
      set exits [get_pins -quiet $source_unit/* -filter "direction == output"]
      if {[llength $exits] == 0} {
        continue
      }
      lappend filter -through $exits
    }
    set slacks [list]
    set hold_path ""
    foreach {side corner} {min BC max WC} {
      set found [find_timing_paths {*}$filter -path_delay $side \
                   -corner $corner -group_path_count 1 -endpoint_path_count 1]
      if {[llength $found] == 0} {
        lappend slacks ""
        continue
      }
      set worst [lindex $found 0]
      set slack [get_property $worst slack]
      lappend slacks $slack
      if {$slack < 0} {
        lappend failures "$source_unit to $sink_unit: $corner [expr {$side eq {min} ? {hold} : {setup}}] slack $slack ps"
      }
      if {$side eq "min"} {
        set hold_path "[get_full_name [get_property $worst startpoint]] -> [get_full_name [get_property $worst endpoint]]"
      }
      report_checks {*}$filter -path_delay $side -corner $corner \
        -format full_clock_expanded -fields {slew capacitance} -digits 2 >> $path_file
    }
    if {[lindex $slacks 0] eq "" && [lindex $slacks 1] eq ""} {
      continue
    }
    incr timed
    set shown [lmap slack $slacks {expr {$slack eq "" ? "-" : [format %.2f $slack]}}]
    note [format "%-12s %-12s %10s %10s  %s" $source_unit $sink_unit {*}$shown $hold_path]
  }
}
note "$timed pairs timed, full paths in paths.txt"

# ----------------------------------------------------------------------------
# Not timed
# ----------------------------------------------------------------------------

note ""
note "Units not timed"
if {[dict size $missing] == 0} {
  note "none"
}
dict for {instance reason} $missing {
  set neighbours [expr {[dict exists $links $instance] ? [lsort [dict keys [dict get $links $instance]]] : {}}]
  note "$instance ($reason): paths to and from [join $neighbours {, }] not timed"
  lappend failures "$instance not timed"
}

note ""
note "Run time [expr {[clock seconds] - $start_time}] s"
if {[llength $failures] == 0} {
  note "PASS"
} else {
  foreach failure $failures {
    note "FAIL $failure"
  }
}
close $summary
