task automatic test_llc_sampling();
  int shift = rng.range(1, 3);
  $display("LLC sampling shift %0d", shift);

  // every candidate of every engine is LLC-only, so the issue order is the order of LLC-only loads
  reg_write(RegCtrl, CtrlReset & ~ctrl_adaptive(EngStride) & ~ctrl_adaptive(EngStream));
  reg_write(reg_eng_static(EngStride), row(16, 4, 0));
  if (engine_built(EngStream)) reg_write(reg_eng_static(EngStream), row(16, 4, 0));
  reg_write(RegIssue, issue_value(48, 1, shift));
  direct_sweep(64'h8001_1000, 52'h0_1B00_0000, 64, 120, 1, 8);
  wait_idle();

  if (issued_lines.size() < 40) test_fail($sformatf("only %0d issued", issued_lines.size()));
  foreach (issued_fills[i]) begin
    fill_e expected = i % (1 << shift) == 0 ? FillL2 : FillLlc;
    if (issued_fills[i] != expected)
      test_fail($sformatf("LLC-only load %0d (line %h) with shift %0d sent with fill %0d", i,
                          issued_lines[i], shift, issued_fills[i]));
  end
endtask
