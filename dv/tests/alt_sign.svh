task automatic test_alt_sign();
  logic [PcW-1:0] pc = 64'h0000_0000_8000_1200;
  logic [PaW-1:0] base = 52'h0_0456_0000;
  int filler = 1;

  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  set_exact(1);

  // deltas of +3s and -s on one PC, all lines distinct
  for (int i = 0; i < 40; i++) begin
    direct_access(pc, base + PaW'(256 * (i % 2 == 0 ? i : i + 2)), 0);
    direct_gap(3);
  end
  wait_idle();

  // Deltas of exactly +s and -s. Between two visits 33 one-time PCs push the line out of the
  // recent-line filter. Their PCs are below 2^18 with pc[6:2] not zero, so they hash to other
  // stride sets than the test PC (set 0) and cannot evict it.
  pc = 64'h0000_0000_0002_0000;
  for (int i = 0; i < 10; i++) begin
    direct_access(pc, base + 52'h10_0000 + PaW'((i % 2) * 512), 0);
    for (int j = 0; j < 33; j++) begin
      if (filler % 32 == 0) filler++;
      direct_access(64'(4 * filler), 52'h0_7000_0000 + PaW'(filler * 64 * 37), 0);
      filler++;
    end
    direct_gap(2);
  end
  wait_idle();

  if (issued_count != 0) test_fail($sformatf("%0d prefetches issued", issued_count));
endtask
