# Slow corner only, so every figure below is a WC figure.
# The last summary is removed first, so a run that stops early leaves none behind.
set summary $::env(REPORTS_DIR)/synth_summary.rpt
file delete -force $summary

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing_wc.rpt
sta::redirect_file_begin $report

# SUMMARY
# The violation count is read only after report_tns, because openroad crashes
# when it is the first timing query.
report_wns -max -digits 1
report_tns -max -digits 1
sta::report_line "failing endpoints [sta::endpoint_violation_count max]"

# WORST PATHS
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1

# UNIT ENDPOINTS
# A unit's endpoints are its flops' data pins and its macros' input pins other
# than the clock, as the SRAM macros of the spatial and correlation engines take
# their address, write data and enables straight from the unit's logic.
proc unit_endpoints {unit} {
  set pins [get_pins -quiet $unit.*/D]
  set macros [get_cells -quiet -filter "is_memory" $unit.*]
  if { [llength $macros] > 0 } {
    set pins [concat $pins [get_pins -quiet -of_objects $macros \
      -filter "direction == input && is_register_clock == 0"]]
  }
  return $pins
}

# An empty -to list stops the timing commands with an error, so a unit without
# endpoints or paths is written as none, which the summary script fails.
proc worst_slack {pins} {
  if { [llength $pins] == 0 } {
    return none
  }
  set worst {}
  foreach path [find_timing_paths -path_delay max -to $pins] {
    set slack [get_property $path slack]
    if { $worst == {} || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst == {} } {
    return none
  }
  return [format "%.1f" $worst]
}

# WORST PATH PER UNIT
set lines [list [format "period %.1f" [get_property [get_clocks clk_i] period]]]
foreach unit {u_train u_stride u_stream u_spatial u_corr u_issue u_feedback u_regs} {
  set endpoints [unit_endpoints $unit]
  sta::report_line "unit $unit"
  if { [llength $endpoints] == 0 } {
    sta::report_line "no endpoints"
  } else {
    report_checks -path_delay max -to $endpoints -fields {fanout} -digits 1
  }
  lappend lines "unit $unit [worst_slack $endpoints]"
}
sta::report_line "unit outputs"
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 1
lappend lines "outputs [worst_slack [all_outputs]]"

# FAILING ENDPOINTS
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1

sta::redirect_file_end

# UNIT SUMMARY
set out [open $summary w]
puts $out [join $lines "\n"]
close $out

puts [exec head -3 $report]
puts [exec cat $summary]
