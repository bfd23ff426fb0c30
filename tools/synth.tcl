# ============================================================================
# synth.tcl : gatesyn synthesis of the top or one unit
# ============================================================================
#
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR [proof]

lassign $argv top file_list sdc_file out_dir proof

# Liberty files with the macros last, since the first sets the units
set libs      $::env(SYNTH_LIBS)
set dont_use  $::env(SYNTH_DONT_USE)
set threads   [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set max_ends  100000

file mkdir $out_dir

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use
set_thread_count $threads

# Registers keep the polarity of the RTL so that the equivalence check can
# pair them.
set_design_rules -same_polarity

# gatesyn spends all slack it sees on area, so a stage that fits the clock
# is rebuilt until it just meets it. The aim keeps a share of the period
# free on every path for layout, and the fan-out limit buffers operand nets
# here rather than in layout, so the timing report sees them buffered.
set aim         [expr {[info exists ::env(SYNTH_AIM)] ? $::env(SYNTH_AIM) : 0.85}]
set max_fanout  [expr {[info exists ::env(SYNTH_MAX_FANOUT)] ? $::env(SYNTH_MAX_FANOUT) : 16}]
set_layout_estimate -figures [list aim $aim]

set sources [list]
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_channel
read_rtl -top $top {*}$sources

read_sdc $sdc_file
set_max_fanout $max_fanout [current_design]

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

# The stages and the reference with its findings guide the equivalence check
if {$proof eq "proof"} {
  file mkdir $out_dir/ref
  synthesize -stages $out_dir/stages
  write_reference -findings $out_dir/ref/$top.findings $out_dir/ref/$top.ref.v
} else {
  # A path that misses the aim makes the medium build relax every path of
  # its clock by as much, which in the top slows the multiplier stages past
  # the clock. The high effort build also makes the medium one and keeps the
  # better of the two. The seed only changes the order in which gates are
  # met (SYNTH_SEED, 1 by default).
  set seed [expr {[info exists ::env(SYNTH_SEED)] ? $::env(SYNTH_SEED) : 1}]
  synthesize -effort high -seed $seed
}
write_netlist $out_dir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results                                   > $out_dir/results.txt
report_cell_usage                                > $out_dir/cells.txt
report_checks -path_count 3                      > $out_dir/worst_paths.txt
report_estimate -path_count 4                    > $out_dir/estimate.txt
report_checks -path_count $max_ends -format end  > $out_dir/endpoints.txt

# Failing endpoints by unit, the first level of the instance path. The
# endpoint report is sorted worst first, so the first line of a unit is its
# worst path.
set counts [dict create]
set worst  [dict create]
set ends_channel [open $out_dir/endpoints.txt r]
foreach line [split [read $ends_channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack startpoint]} {
    continue
  }
  if {$slack >= 0} {
    continue
  }
  set unit [expr {[string first . $endpoint] < 0 ? "ports" : [lindex [split $endpoint .] 0]}]
  dict incr counts $unit
  if {![dict exists $worst $unit]} {
    dict set worst $unit [list $slack $startpoint $endpoint]
  }
}
close $ends_channel

set summary [open $out_dir/failing_by_unit.txt w]
puts $summary [format "%-14s %8s %10s  %s" unit failing worst_ps "startpoint -> endpoint"]
dict for {unit path} $worst {
  lassign $path slack startpoint endpoint
  puts $summary [format "%-14s %8d %10.1f  %s -> %s" $unit [dict get $counts $unit] $slack $startpoint $endpoint]
}
close $summary

# A unit synthesized alone for its layout has no paths between units
if {$top eq "bcy_top"} {

  # --------------------------------------------------------------------------
  # Paths between units
  # --------------------------------------------------------------------------

  # The top is laid out unit by unit, so a path that starts in one u_*
  # instance and ends in another is timed here alone. Starts are register and
  # macro clock pins, ends their data and macro input pins, grouped by the
  # first level of the instance path.
  proc unit_of {name} {
    set first [lindex [split $name ./] 0]
    return [expr {[string match u_* $first] ? $first : ""}]
  }

  # Report commands write to files, so each is read back as text
  proc report_text {args} {
    set scratch $::out_dir/report.tmp
    report_checks {*}$args > $scratch
    set channel [open $scratch r]
    set text [read $channel]
    close $channel
    file delete $scratch
    return $text
  }

  set starts [dict create]
  set ends   [dict create]
  foreach pin [all_registers -clock_pins] {
    set unit [unit_of [get_full_name $pin]]
    if {$unit ne ""} {
      dict lappend starts $unit $pin
    }
  }
  foreach pin [all_registers -data_pins] {
    set unit [unit_of [get_full_name $pin]]
    if {$unit ne ""} {
      dict lappend ends $unit $pin
    }
  }
  set macro_count 0
  foreach cell [get_cells -hierarchical -filter "is_macro == 1" *] {
    set unit [unit_of [get_full_name $cell]]
    if {$unit eq ""} {
      continue
    }
    incr macro_count
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[get_property $pin is_register_clock]} {
        dict lappend starts $unit $pin
      } else {
        dict lappend ends $unit $pin
      }
    }
  }
  set units [lsort [dict keys $starts]]
  if {[llength $units] < 2} {
    error "fewer than two units found, no path between units can be timed"
  }

  proc ends_outside {ends unit} {
    set outside [list]
    dict for {other pins} $ends {
      if {$other ne $unit} {
        lappend outside {*}$pins
      }
    }
    return $outside
  }

  # Worst path from each unit into the others, and the worst of each pair
  set pairs [dict create]
  set worst ""
  foreach unit $units {
    set text [report_text -from [dict get $starts $unit] -to [ends_outside $ends $unit] \
                -path_count 1000000 -format end]
    foreach line [split $text "\n"] {
      if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack startpoint]} {
        continue
      }
      set key [list $unit [unit_of $endpoint]]
      if {![dict exists $pairs $key] || $slack < [lindex [dict get $pairs $key] 0]} {
        dict set pairs $key [list $slack $startpoint $endpoint]
      }
      if {$worst eq "" || $slack < [lindex $worst 0]} {
        set worst [list $slack $startpoint $endpoint]
      }
    }
  }
  if {$worst eq ""} {
    error "no path between units was timed"
  }
  lassign $worst worst_slack worst_start worst_end

  set pair_file [open $out_dir/between_units.txt w]
  puts $pair_file "Worst setup slack of the paths from each unit to each other unit, $macro_count macros included"
  puts $pair_file ""
  puts $pair_file [format "%-12s %-12s %10s  %s" from to worst_ps "startpoint -> endpoint"]
  foreach key [lsort [dict keys $pairs]] {
    lassign [dict get $pairs $key] slack startpoint endpoint
    puts $pair_file [format "%-12s %-12s %10.1f  %s -> %s" {*}$key $slack $startpoint $endpoint]
  }
  puts $pair_file ""
  puts $pair_file [report_text -from [get_pins $worst_start] -to [get_pins $worst_end] -path_count 1]
  close $pair_file

  # --------------------------------------------------------------------------
  # Unit outputs driven through logic
  # --------------------------------------------------------------------------

  # The table of syn/unit_outputs.py names, for each unit output that reaches
  # another unit through logic, the registers behind it. Each is timed from
  # those registers to the units that read it.
  proc has_prefix {name prefix} {
    set rest [string range $name [string length $prefix] end]
    return [expr {[string equal -length [string length $prefix] $prefix $name]
                  && [regexp {^[][$./]} $rest]}]
  }

  set table_file [expr {[info exists ::env(UNIT_OUTPUTS)] ? $::env(UNIT_OUTPUTS) : "$out_dir/unit_outputs.tsv"}]
  set output_rows [list]
  if {[file exists $table_file]} {
    set table_channel [open $table_file r]
    gets $table_channel
    while {[gets $table_channel line] >= 0} {
      if {$line eq ""} {
        continue
      }
      lassign [split $line "\t"] unit output readers registers inputs
      set from [list]
      if {[dict exists $starts $unit]} {
        foreach pin [dict get $starts $unit] {
          set name [string range [get_full_name $pin] [string length $unit.] end]
          foreach register $registers {
            if {[has_prefix $name $register]} {
              lappend from $pin
              break
            }
          }
        }
      }
      set to [list]
      foreach reader [split $readers ,] {
        if {[dict exists $ends $reader]} {
          lappend to {*}[dict get $ends $reader]
        }
      }
      set slack "NOT TIMED"
      set path  "no register of $registers found"
      if {[llength $from] > 0 && [llength $to] > 0} {
        set path "no timed path to $readers"
        set text [report_text -from $from -to $to -path_count 1 -format end]
        if {[regexp {Endpoint (\S+), slack (\S+), from (\S+)} $text -> endpoint slack startpoint]} {
          set slack [format %.1f $slack]
          set path  "$startpoint -> $endpoint"
        }
      }
      lappend output_rows [list $unit $output $readers $slack $path]
    }
    close $table_channel
  }

  # --------------------------------------------------------------------------
  # Summary
  # --------------------------------------------------------------------------

  set summary [open $out_dir/failing_by_unit.txt a]
  puts $summary ""
  puts $summary "Worst path between units (all pairs in between_units.txt)"
  puts $summary [format "%10.1f  %s -> %s" $worst_slack $worst_start $worst_end]
  puts $summary ""
  puts $summary "Unit outputs that reach another unit through logic"
  if {![file exists $table_file]} {
    puts $summary "NOT TIMED: no table, run syn/unit_outputs.py --out $table_file"
  } else {
    puts $summary [format "%-12s %-24s %-24s %10s  %s" unit output readers slack_ps "startpoint -> endpoint"]
    foreach row $output_rows {
      puts $summary [format "%-12s %-24s %-24s %10s  %s" {*}$row]
    }
  }
  close $summary
}
