task automatic test_dr3_all_late();
  localparam int Lines = 512;
  logic [PcW-1:0] pc = 64'h0000_0000_8000_9080;
  logic [PaW-1:0] base = 52'h0_0B00_0000;
  logic [PaW-1:0] flood = 52'h0_2B00_0000;
  longint unsigned useful, late, useless;

  // A static row of degree 1 keeps each prefetch one line, 8 cycles, ahead of its demand,
  // far less than the memory latency.
  perf_fresh(200);
  set_exact(1);
  reg_write(RegCtrl, CtrlReset & ~32'h100);
  reg_write(reg_eng_static(0), row(4, 1, 1));
  direct_sweep(pc, base, 64, Lines, 1, 8);
  wait_idle();

  // Evict everything the sweep brought in, with the block disabled, so that lines which had
  // a late merge must leave the L2 without an evicted-unused event.
  reg_write(RegCtrl, (CtrlReset & ~32'h100) & ~32'h1);
  l2.memory_latency = 60;
  for (int way = 0; way < 17; way++)
    direct_sweep(64'h0000_0000_8000_9180 + 64'(4 * way), flood + PaW'(way) * 52'h2_0000, 64,
                 Lines + 8, 1, 3);
  wait_idle();

  read_engine_sum(CntUseful, useful);
  read_engine_sum(CntLate, late);
  read_engine_sum(CntUseless, useless);
  $display("figure: dr3_all_late issued %0d, late merges %0d, first uses %0d, timeliness %0.3f, evicted unused %0d; counters useful %0d late %0d useless %0d",
           l2.prefetches_accepted, l2.late_merges, l2.first_uses,
           perf_ratio(l2.first_uses, l2.first_uses + l2.late_merges),
           l2.evicted_unused, useful, late, useless);

  if (l2.late_merges < Lines / 2) test_fail($sformatf("only %0d late merges", l2.late_merges));
  if (l2.first_uses != 0)
    test_fail($sformatf("%0d first uses, every prefetch must be late", l2.first_uses));
  if (useful != late) test_fail($sformatf("useful counter %0d, late counter %0d", useful, late));
  if (late != l2.late_merges)
    test_fail($sformatf("late counter %0d, the L2 sent %0d late merges", late, l2.late_merges));
  if (model_engine_sum(CntUseful) != model_engine_sum(CntLate))
    test_fail("model useful and late counters differ");
  if (useless != l2.evicted_unused)
    test_fail($sformatf("useless counter %0d, the L2 sent %0d evicted unused", useless,
                        l2.evicted_unused));
  if (l2.evicted_unused == 0) test_fail("no prefetched line was evicted unused");
endtask
