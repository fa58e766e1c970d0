task automatic test_rev2_llc_samples();
  localparam int EpochLength = 1024;
  localparam int Epochs = 5;
  int levels[Epochs];
  longint loads;
  longint expected_samples;
  string text = "";

  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  reg_write(RegEpoch, EpochLength);
  reg_write(reg_eng_static(0), RowStaticReset & ~32'h1_0000);
  for (int level = 0; level < NumLevels; level++)
    reg_write(reg_eng_level(0, level), row_reset(level) & ~32'h1_0000);
  set_exact(1);

  direct_sweep(64'h0000_0000_8000_E080, 52'h0_1E00_0000, 64, Epochs * EpochLength, 1, 4);
  for (int epoch = 1; epoch <= Epochs; epoch++) begin
    perf_wait_epoch(epoch, EpochLength);
    perf_check_levels($sformatf("after epoch %0d", epoch), levels[epoch-1]);
    text = {text, $sformatf(" %0d", levels[epoch-1])};
  end
  wait_idle();

  // one LLC-only load in 16 goes out as an L2 fill, the first one included
  loads = perf_l2_fill_issues + perf_llc_issues;
  expected_samples = (loads + 15) / 16;
  $display("figure: rev2_llc_samples %0d requests, %0d L2 fills (one in 16 gives %0d), %0d LLC only, stride levels%s, accuracy of the L2 fills %0.3f",
           loads, perf_l2_fill_issues, expected_samples, perf_llc_issues, text,
           perf_ratio(l2.first_uses + l2.late_merges, perf_l2_fill_issues));

  if (perf_l2_fill_issues == 0) test_fail("no request carried an L2 fill");
  if (perf_l2_fill_issues < expected_samples - 1 || perf_l2_fill_issues > expected_samples + 1)
    test_fail($sformatf("%0d L2 fills among %0d requests", perf_l2_fill_issues, loads));
  foreach (levels[i])
    if (levels[i] < ResetLevel)
      test_fail($sformatf("accurate LLC-only engine fell to level %0d after epoch %0d", levels[i],
                          i + 1));
endtask
