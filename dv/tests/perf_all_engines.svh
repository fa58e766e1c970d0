// The stride targets in the reset configuration, where every engine is enabled, on unit stride
// and on struct strides, 2 MiB pages. Each trace is compared with its own run with the block
// disabled.
task automatic test_perf_all_engines();
  string traces[6] = '{"array_sweep", "struct_stride_24", "struct_stride_48", "struct_stride_80",
                       "struct_stride_96", "struct_stride_160"};
  perf_run_t enabled, baseline;
  string figures = "";
  string missed = "";
  logic [31:0] value;

  watchdog_cycles = 20_000_000;
  perf_ctrl = CtrlReset;
  foreach (traces[i]) begin
    string text;
    perf_trace(traces[i], 1, 0, baseline);
    perf_trace(traces[i], 1, 1, enabled);
    reg_read(RegCtrl, value);
    if (value != CtrlReset) test_fail($sformatf("CTRL 0x%08h in the enabled run", value));
    text = "";
    for (int engine = 0; engine < NumEngines; engine++)
      text = {text, $sformatf(" %s %0d", regs_engine_name(engine), l2.source_taken[engine])};
    figures = {figures, $sformatf(" | %s %s, taken by engine%s", traces[i],
                                  perf_summary(enabled, baseline), text)};
    if (missed == "") missed = perf_target_miss(enabled, baseline);
  end
  $display("figure: perf_all_engines%s", figures);

  if (missed != "") test_fail(missed);
endtask
