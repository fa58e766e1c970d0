# Slow corner only, so every figure below is a WC figure.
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

# WORST PATH PER UNIT
foreach unit {u_train u_stride u_stream u_spatial u_corr u_issue u_feedback u_regs} {
  sta::report_line "unit $unit"
  report_checks -path_delay max -to [get_pins $unit.*/D] -fields {fanout} -digits 1
}
sta::report_line "unit outputs"
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 1

# FAILING ENDPOINTS
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1

sta::redirect_file_end
puts [exec head -3 $report]
