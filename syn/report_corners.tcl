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
