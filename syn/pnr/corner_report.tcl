# -----------------------------------------------------------------------------
# corner_report.tcl
# Worst slack of each corner and unrouted nets
# -----------------------------------------------------------------------------

# Run after the final report, with the routed design and its parasitics loaded

set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel [open $report_file w]
close $channel

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report_file
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins must have a wire
set signal_nets 0
set unrouted    0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set channel [open $report_file a]
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted"
close $channel
