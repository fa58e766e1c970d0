task automatic test_dr7_struct();
  int strides[5] = '{24, 48, 80, 96, 160};
  perf_run_t runs[5];
  string figures = "";
  string missed = "";

  watchdog_cycles = 8_000_000;
  foreach (strides[i]) begin
    perf_trace($sformatf("struct_stride_%0d", strides[i]), 1, 1, runs[i]);
    figures = {figures, $sformatf(" %0d B accuracy %0.3f (%0d of %0d)", strides[i],
                                  perf_accuracy(runs[i]), runs[i].first_uses + runs[i].late_merges,
                                  runs[i].issued)};
    if (missed == "" && perf_accuracy(runs[i]) < PerfAccuracyTarget)
      missed = $sformatf("struct stride %0d B: accuracy %0.3f below %0.2f", strides[i],
                         perf_accuracy(runs[i]), PerfAccuracyTarget);
  end
  $display("figure: dr7_struct%s", figures);

  if (missed != "") test_fail(missed);
endtask
