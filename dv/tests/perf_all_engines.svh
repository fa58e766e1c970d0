// The stride and stream targets again, with every built engine enabled.
task automatic test_perf_all_engines();
  perf_run_t enabled_2m, baseline_2m;
  string figures[2];
  string missed[3];
  string sweep;

  watchdog_cycles = 8_000_000;
  perf_ctrl = CtrlReset | ctrl_enable(EngStream);

  perf_trace("array_sweep", 1, 1, enabled_2m);
  perf_trace("array_sweep", 1, 0, baseline_2m);
  sweep = $sformatf("array_sweep %s", perf_summary(enabled_2m, baseline_2m));
  missed[0] = perf_target_miss(enabled_2m, baseline_2m);
  perf_const_stride_trace("struct_stride_96", 96, figures[0], missed[1]);
  perf_const_stride_trace("struct_stride_160", 160, figures[1], missed[2]);
  $display("figure: perf_all_engines %s | %s | %s", sweep, figures[0], figures[1]);

  foreach (missed[i]) if (missed[i] != "") test_fail(missed[i]);
endtask
