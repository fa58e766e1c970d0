task automatic test_dist_deg_write();
  // static engine, static row rewritten during a sweep
  reg_write(RegCtrl, CtrlReset & ~(1 << 8));
  reg_write(reg_eng_static(0), row(4, 1, 1));
  direct_sweep(64'h8000_8000, 52'h0_1100_0000, 64, 700, 1, 3);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(rng.range(40, 250));
    reg_write(reg_eng_static(0), row(rng.range(1, 64), rng.range(1, 8), rng.range(0, 1)));
  end
  wait_traffic_done();
  wait_idle();

  // adaptive engine, row of the current level rewritten during a sweep
  reg_write(RegCtrl, CtrlReset);
  direct_sweep(64'h8000_8104, 52'h0_1200_0000, 128, 700, 1, 3);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(rng.range(40, 250));
    reg_write(reg_eng_level(0, 2), row(rng.range(1, 64), rng.range(1, 8), rng.range(0, 1)));
  end
  wait_traffic_done();
  if (issued_count == 0) test_fail("no prefetch issued");
endtask
