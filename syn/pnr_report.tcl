source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/pnr_summary.rpt
set out [open $report w]

# ROUTED NETS
# A signal or clock net with two or more pins must carry wires.
set total 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr total
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts $out "unrouted [$net getName]"
    }
  }
}
puts $out "nets [expr { $total - $unrouted }] routed of $total"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $corner] $min_max]]
    puts $out [format "%s %s %.1f" $check $corner $slack]
  }
}
close $out

# WORST PATHS
file delete -force $::env(REPORTS_DIR)/pnr_paths.rpt
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -fields {fanout} -digits 1 \
    >> $::env(REPORTS_DIR)/pnr_paths.rpt
  report_checks -scenes $corner -path_delay min -fields {fanout} -digits 1 \
    >> $::env(REPORTS_DIR)/pnr_paths.rpt
}

puts [exec cat $report]
