task automatic test_region_switch();
  // large-page sweeps while the region mode goes from 2 MiB to 4 KiB and back
  direct_sweep(64'h8000_9000, 52'h0_1300_0F00, 64, 1200, 1, 2);
  direct_sweep(64'h8000_9104, 52'h0_1380_0000, 320, 500, 1, 5);
  wait_cycles(rng.range(300, 700));
  reg_write(RegCtrl, CtrlReset & ~2);
  wait_cycles(rng.range(300, 700));
  reg_write(RegCtrl, CtrlReset);
  wait_cycles(rng.range(100, 400));
  reg_write(RegCtrl, CtrlReset & ~2);
  wait_cycles(rng.range(100, 400));
  reg_write(RegCtrl, CtrlReset);
  wait_traffic_done();
  if (issued_count == 0) test_fail("no prefetch issued");
endtask
