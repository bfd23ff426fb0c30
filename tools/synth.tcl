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

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

# The stages and the reference with its findings guide the equivalence check
if {$proof eq "proof"} {
  file mkdir $out_dir/ref
  synthesize -stages $out_dir/stages
  write_reference -findings $out_dir/ref/$top.findings $out_dir/ref/$top.ref.v
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results                                   > $out_dir/results.txt
report_cell_usage                                > $out_dir/cells.txt
report_checks -path_count 3                      > $out_dir/worst_paths.txt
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
