# ============================================================================
# report_corners.tcl : slack at each corner and unrouted nets
# ============================================================================

set corner_report [open $::env(REPORTS_DIR)/corners.txt w]

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set wns [worst_slack $side -corner $corner]
    set tns [total_negative_slack $side -corner $corner]
    puts $corner_report [format "%-4s %-6s wns %10.2f tns %12.2f" $corner $check $wns $tns]
  }
}

# Port clock against the tree at each corner. The output hold check takes
# the late arrival at the port reference, and the registers' range comes
# from the clock latency report.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock core_clock -corner $corner
  set latency_text [sta::redirect_string_end]
  set tree_min nan
  set tree_max nan
  regexp {\n\s*([-0-9.]+)\s+([-0-9.]+) latency\n} $latency_text -> tree_min tree_max
  set port_arrival nan
  set hold_end [lindex [find_timing_paths -path_delay min -corner $corner -to [all_outputs]] 0]
  if {$hold_end ne ""} {
    set port_arrival [expr {[$hold_end target_clk_delay] * 1e12}]
  }
  puts $corner_report [format "%-4s clock  port %8.2f tree %8.2f to %8.2f" \
                         $corner $port_arrival $tree_min $tree_max]
}

# Signal nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $corner_report "unrouted $unrouted"

close $corner_report
