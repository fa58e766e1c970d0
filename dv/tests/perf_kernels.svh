task automatic test_perf_kernels();
  string kernels[2] = '{"hash_probe", "gather"};
  string text = "";
  eng_perf_t enabled, baseline;

  watchdog_cycles = 40_000_000;
  eng_record = 0;
  foreach (kernels[k]) begin
    eng_perf_trace(kernels[k], 1, 1, 0, enabled);
    eng_perf_trace(kernels[k], 1, 0, 0, baseline);
    text = {text, $sformatf(" | %s %s", kernels[k], perf_summary(enabled.run, baseline.run))};
  end
  $display("figure: perf_kernels reset configuration%s", text);
endtask
