# ============================================================================
# port_delays.tcl : delays behind the ports of one routed unit
# ============================================================================

set module   $::env(PORT_DELAYS_MODULE)
set results  $::env(PORT_DELAYS_RESULTS)
set out_file $::env(PORT_DELAYS_OUT)

# ----------------------------------------------------------------------------
# Routed unit at the slow corner
# ----------------------------------------------------------------------------

foreach lib $::env(PORT_DELAYS_LIBS) {
  read_liberty $lib
}
read_verilog $results/6_final.v
link_design $module
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# Every port delay counts from the unit's reference register. Setting them
# all to zero makes each path's delay the period less its uncertainty and
# its slack.
set sdc_channel [open $results/6_final.sdc r]
set sdc_text [read $sdc_channel]
close $sdc_channel
if {![regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference]} {
  error "$results/6_final.sdc names no reference pin"
}
if {![regexp {set_clock_uncertainty -setup ([0-9.]+) core_clock} $sdc_text -> margin]} {
  error "$results/6_final.sdc gives no setup uncertainty"
}
set period [get_property [get_clocks core_clock] period]
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay  0 -clock core_clock -reference_pin [get_pins $reference] $inputs
set_output_delay 0 -clock core_clock -reference_pin [get_pins $reference] $outputs

# ----------------------------------------------------------------------------
# Starts and ends inside the unit
# ----------------------------------------------------------------------------

# Macros are not registers to the timer, so their pins are added by hand
set macros [get_cells -quiet -filter "ref_name =~ fakeram*"]
set starts [all_registers -clock_pins]
set ends   [all_registers -data_pins]
if {[llength $macros] > 0} {
  set starts [concat $starts [get_pins -of_objects $macros -filter "name == clk"]]
  set ends   [concat $ends [get_pins -of_objects $macros -filter "direction == input && name != clk"]]
}

# Port bits grouped by bus
proc buses {ports} {
  set groups [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    if {$name eq "i_clk" || $name eq "i_cam_clk"} {
      continue
    }
    dict lappend groups [regsub {\[\d+\]$} $name ""] $port
  }
  return $groups
}

# Delay of the worst path, or nothing where there is none
proc worst_delay {args} {
  set found [find_timing_paths {*}$args -path_delay max -group_path_count 1 -endpoint_path_count 1]
  if {[llength $found] == 0} {
    return ""
  }
  set slack [get_property [lindex $found 0] slack]
  if {$slack eq "INF" || $slack eq "-INF"} {
    return ""
  }
  return [expr {$::period - $::margin - $slack}]
}

# ----------------------------------------------------------------------------
# Delays
# ----------------------------------------------------------------------------

# One line a bus: out (register to port), in (port to register) or through
# (input bus to output bus), in ps from the reference register's clock.
set channel [open $out_file w]
puts $channel "# unit\tkind\tport\tto\tdelay_ps"
set input_buses  [buses $inputs]
set output_buses [buses $outputs]

dict for {bus ports} $output_buses {
  set delay [worst_delay -from $starts -to $ports]
  if {$delay ne ""} {
    puts $channel [format "%s\tout\t%s\t-\t%.1f" $module $bus $delay]
  }
  if {[worst_delay -from $inputs -to $ports] eq ""} {
    continue
  }
  dict for {in_bus in_ports} $input_buses {
    set delay [worst_delay -from $in_ports -to $ports]
    if {$delay ne ""} {
      puts $channel [format "%s\tthrough\t%s\t%s\t%.1f" $module $in_bus $bus $delay]
    }
  }
}

dict for {bus ports} $input_buses {
  set delay [worst_delay -from $ports -to $ends]
  if {$delay ne ""} {
    puts $channel [format "%s\tin\t%s\t-\t%.1f" $module $bus $delay]
  }
}
close $channel
