task automatic test_perf_unit_stride();
  perf_run_t enabled_2m, baseline_2m, enabled_4k, baseline_4k;
  string missed;

  watchdog_cycles = 8_000_000;
  perf_trace("array_sweep", 1, 1, enabled_2m);
  perf_trace("array_sweep", 1, 0, baseline_2m);
  perf_trace("array_sweep", 0, 1, enabled_4k);
  perf_trace("array_sweep", 0, 0, baseline_4k);

  // array_sweep loads 8-byte elements, so the stride engine steps one line at a time
  $display("figure: perf_unit_stride array_sweep %s, %0.1f cycles per new line, distance %0.1f lines; %s, %0.1f cycles per new line",
           perf_summary(enabled_2m, baseline_2m),
           perf_ratio(enabled_2m.cycles, enabled_2m.new_lines),
           perf_distance_lines(enabled_2m, 8), perf_summary(enabled_4k, baseline_4k),
           perf_ratio(enabled_4k.cycles, enabled_4k.new_lines));

  missed = perf_target_miss(enabled_2m, baseline_2m);
  if (missed != "") test_fail(missed);
endtask
