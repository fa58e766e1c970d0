// One struct_stride trace against the targets, 2 MiB pages first, then 4 KiB frames.
task automatic perf_const_stride_trace(input string name, input int stride_bytes,
                                       output string figures, output string missed);
  perf_run_t enabled_2m, baseline_2m, enabled_4k, baseline_4k;

  perf_trace(name, 1, 1, enabled_2m);
  perf_trace(name, 1, 0, baseline_2m);
  perf_trace(name, 0, 1, enabled_4k);
  perf_trace(name, 0, 0, baseline_4k);
  figures = $sformatf("%s %s, %0.1f cycles per new line, distance %0.1f lines; %s, %0.1f cycles per new line",
                      name, perf_summary(enabled_2m, baseline_2m),
                      perf_ratio(enabled_2m.cycles, enabled_2m.new_lines),
                      perf_distance_lines(enabled_2m, stride_bytes),
                      perf_summary(enabled_4k, baseline_4k),
                      perf_ratio(enabled_4k.cycles, enabled_4k.new_lines));
  missed = perf_target_miss(enabled_2m, baseline_2m);
endtask

task automatic test_perf_const_stride();
  string figures[2];
  string missed[2];

  watchdog_cycles = 8_000_000;
  perf_const_stride_trace("struct_stride_96", 96, figures[0], missed[0]);
  perf_const_stride_trace("struct_stride_160", 160, figures[1], missed[1]);
  $display("figure: perf_const_stride %s | %s", figures[0], figures[1]);

  foreach (missed[i]) if (missed[i] != "") test_fail(missed[i]);
endtask
