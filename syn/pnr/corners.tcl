# =============================================================================
# corners.tcl : slack per corner and unrouted nets
# =============================================================================
# Sourced after global routing and again by the final report, with the
# parasitics of that stage loaded. Writes 5_1_corners.rpt or 6_corners.rpt in
# the reports folder. The final report writes 6_final.odb before it runs.

set final  [file exists $::env(RESULTS_DIR)/6_final.odb]
set report $::env(REPORTS_DIR)/[expr {$final ? "6" : "5_1"}]_corners.rpt
set file   [open $report w]

# ------------------------------------------------------------------------------
# Worst setup and hold slack per corner
# ------------------------------------------------------------------------------
# The scene query gives seconds, the report gives picoseconds.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
    puts $file [format "slack %-3s %-5s %.1f" $corner $check [expr {$slack * 1e12}]]
  }
}

# ------------------------------------------------------------------------------
# Signal nets with two or more pins and no wire, after detailed routing
# ------------------------------------------------------------------------------
set unrouted 0
set signal   0
set nets     {}
if {$final} {
  set nets [[ord::get_db_block] getNets]
}
foreach net $nets {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$final} {
  puts $file "nets signal $signal unrouted $unrouted"
}

# ------------------------------------------------------------------------------
# Worst path per corner and check
# ------------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    sta::redirect_string_begin
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {fanout} -digits 1
    puts $file "path $corner $delay"
    puts $file [sta::redirect_string_end]
  }
}
close $file
