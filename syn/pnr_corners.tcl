# Corner figures of a routed unit

set ::corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $::corner_report w]

# Append one line to the report
proc note {line} {
  set out [open $::corner_report a]
  puts $out $line
  close $out
}

# Count the signal nets and the routed ones
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
note "nets signal $signal_nets routed $routed_nets"

# Give the worst slack of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    note [format "slack %s %s %.1f" $corner $check [worst_slack -$delay -scene $corner]]
  }
}

# List the failing endpoints of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    note "failing $corner $check"
    report_checks -path_delay $delay -scenes $corner -slack_max 0 -format end \
      -group_path_count 100000 -digits 1 >> $::corner_report
  }
}

# Give the worst path of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    note "path $corner $check"
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::corner_report
  }
}
note "end"
