task automatic test_spatial_buffer_full();
  localparam int Generations = 6;
  logic [LineW-1:0] learn = line_of(52'h0_6800_0000);
  logic [LineW-1:0] filler = line_of(52'h0_6900_0000);
  logic [LineW-1:0] fresh = line_of(52'h0_6A00_0000);
  logic [PcW-1:0] filler_pc = 64'h0000_0000_8005_4000;
  logic [PcW-1:0] burst_pc = 64'h0000_0000_8005_4404;
  int triggers[Generations] = '{3, 9, 14, 17, 22, 28};
  // the burst's first two writes are dropped, so generations 0 and 1 keep their first
  // unconfirmed pattern
  bit kept[Generations] = '{0, 0, 1, 1, 1, 1};
  logic [RegionLines-1:0] patterns[Generations];
  logic [PcW-1:0] pcs[Generations];
  logic [31:0] drops;
  logic err;
  int replay = 0;

  l2.memory_latency = 30;
  engine_alone(EngSpatial, 0);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  // A full table and six generations that 64 fillers end. Then the same six footprints
  // again, which the 58 fillers after them leave as the oldest, so each of their writes is
  // confirmed.
  spatial_fill(filler_pc, filler, 64);
  foreach (patterns[g]) begin
    pcs[g] = 64'h0000_0000_8005_4100 + 64'(4 * g);
    patterns[g] = RegionLines'(rng.next()) | (32'h1 << triggers[g]) |
                  (32'h1 << ((triggers[g] + 1) % RegionLines));
    spatial_learn(pcs[g], learn + LineW'(g) * RegionLines, triggers[g], patterns[g]);
  end
  spatial_fill(filler_pc, filler + 64 * RegionLines, 64);
  foreach (patterns[g])
    spatial_learn(pcs[g], learn + LineW'(Generations + g) * RegionLines, triggers[g],
                  patterns[g]);
  spatial_fill(filler_pc, filler + 128 * RegionLines, 58);
  wait_idle();
  apb_read(EngPatternDropCounter, drops, err);
  if (err || drops != 0) test_fail($sformatf("pattern write drops %0d before the burst, err %b",
                                             drops, err));

  // Six allocations in consecutive cycles replace the six generations. Every cycle's port
  // goes to a read, so the buffer holds four writes and drops the oldest at the fifth and
  // sixth. The fifth allocation reads generation 0's index after its write was dropped and
  // finds the unconfirmed first one, and the sixth reads generation 2's index, whose write
  // still waits in the buffer.
  for (int i = 0; i < 4; i++) begin
    direct_access(burst_pc, {fresh + LineW'(i) * RegionLines, 6'h0}, 1);
    direct_gap(0);
  end
  direct_access(pcs[0], {fresh + 4 * RegionLines + LineW'(triggers[0]), 6'h0}, 1);
  direct_gap(0);
  direct_access(pcs[2], {fresh + 5 * RegionLines + LineW'(triggers[2]), 6'h0}, 1);
  wait_idle();
  begin
    int offsets[$];
    logic [LineW-1:0] expected[$];
    logic [LineW-1:0] seen[$];
    spatial_expected(patterns[2], triggers[2], 64, 8, offsets);
    foreach (offsets[i]) expected.push_back(fresh + 5 * RegionLines + LineW'(offsets[i]));
    eng_lines_from(0, EngSpatial, seen);
    eng_compare_lines("burst", seen, expected);
  end
  apb_read(EngPatternDropCounter, drops, err);
  $display("pattern write drops after the burst: %0d", drops);
  if (err || drops != 2)
    test_fail($sformatf("pattern write drops %0d after the burst, err %b, expected 2", drops,
                        err));

  // the other generations replay from the buffer's writes, the dropped one proposes nothing
  // from its unconfirmed first write
  foreach (patterns[g]) begin
    if (g == 0 || g == 2) continue;
    spatial_replay($sformatf("generation %0d after the burst", g), pcs[g],
                   fresh + LineW'(8 + replay) * RegionLines, triggers[g],
                   kept[g] ? patterns[g] : '0, 64, 8);
    replay++;
  end
endtask
