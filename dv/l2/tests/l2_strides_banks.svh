// L2-11: reads at strides of 4, 8 and 16 lines fall in every bank equally, a stride of 512 lines
// in two banks and a stride of 1,024 lines in one, as the bank fold gives
task automatic test_l2_strides_banks();
  int strides[5] = '{4, 8, 16, 512, 1024};
  int banks_used[5] = '{Cfg.Banks, Cfg.Banks, Cfg.Banks, 2, 1};
  wait_sweep();
  foreach (strides[s]) begin
    longint earlier[int];
    int used = 0;
    longint base = 64'h300_0000 + 64'(s) * 64'h10_0000;
    foreach (memory.reads_of_bank[bank]) earlier[bank] = memory.reads_of_bank[bank];
    for (int index = 0; index < 16 * Cfg.Banks; index++)
      upstream[index % 2].read(LineW'(base + 64'(strides[s]) * index));
    wait_done();
    // after the reads and spaced, so that each finds a free MSHR under the prefetch limit
    for (int index = 0; index < 16 * Cfg.Banks; index++) begin
      prefetcher.prefetch(LineW'(base + 64'h8_0000 + 64'(strides[s]) * index), FillL2, EngStride);
      prefetcher.gap(30);
    end
    wait_done();
    for (int bank = 0; bank < Cfg.Banks; bank++) begin
      longint reads = memory.reads_of_bank.exists(bank) ? memory.reads_of_bank[bank] : 0;
      if (earlier.exists(bank)) reads -= earlier[bank];
      if (reads > 0) used++;
      $display("stride %0d lines: bank %0d read %0d lines", strides[s], bank, reads);
      if (s < 3 && reads != 32)
        test_fail($sformatf("stride %0d lines: bank %0d read %0d of %0d lines", strides[s], bank,
                            reads, 32 * Cfg.Banks));
    end
    expect_count($sformatf("banks used by a stride of %0d lines", strides[s]), used,
                 banks_used[s]);
  end
endtask
