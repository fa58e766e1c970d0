// The spatial engine disabled in the cycle after an allocation that fills the write buffer,
// then the allocated region touched again
task automatic rev_disable_spatial();
  localparam int Kept = 4;
  logic [LineW-1:0] learn = line_of(52'h1_1000_0000);
  logic [LineW-1:0] filler = line_of(52'h1_1100_0000);
  logic [LineW-1:0] burst = line_of(52'h1_1200_0000);
  logic [LineW-1:0] refill = line_of(52'h1_1300_0000);
  logic [LineW-1:0] replay = line_of(52'h1_1400_0000);
  logic [PcW-1:0] filler_pc = 64'h0000_0000_8010_4000;
  logic [PcW-1:0] pc_x = 64'h0000_0000_8010_4104;
  logic [PcW-1:0] pcs[Kept];
  logic [RegionLines-1:0] patterns[Kept];
  int triggers[Kept] = '{4, 11, 17, 26};
  int unsigned on = rev_ctrl(1 << EngSpatial, 1, 0);
  localparam int TriggerX = 7;
  localparam int TouchX = 19;
  logic [LineW-1:0] region_x = burst + 3 * RegionLines;
  longint write_edge;
  longint x_edge = -1;
  int first_access;

  reg_write(RegCtrl, on);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();

  // Four generations with patterns of their own, each the second of its trigger so that its
  // pattern is confirmed when it ends, are the oldest of a full table. X's trigger has stored
  // the footprint of its later touch once.
  foreach (pcs[g]) begin
    pcs[g] = 64'h0000_0000_8010_4200 + 64'(4 * g);
    patterns[g] = RegionLines'(rng.next()) | (RegionLines'(1) << triggers[g]) |
                  (RegionLines'(1) << ((triggers[g] + 2) % RegionLines));
    spatial_learn(pcs[g], learn + LineW'(g) * RegionLines, triggers[g], patterns[g]);
  end
  spatial_learn(pc_x, learn + LineW'(Kept) * RegionLines, TriggerX,
                (RegionLines'(1) << TriggerX) | (RegionLines'(1) << TouchX));
  spatial_fill(filler_pc, filler, 64 - Kept - 1);
  foreach (pcs[g])
    spatial_learn(pcs[g], learn + LineW'(Kept + 1 + g) * RegionLines, triggers[g], patterns[g]);
  spatial_fill(filler_pc, filler + 64 * RegionLines, 64 - Kept);
  wait_idle();

  // Three fillers and then X allocate in consecutive cycles and replace the four, so the write
  // buffer holds their four patterns when the disable acts in the cycle after X's allocation.
  // X leaves the FIFO in p + 4 and is applied in p + 6.
  first_access = eng_accesses.size();
  for (int i = 0; i < 3; i++) begin
    direct_access(filler_pc, {burst + LineW'(i) * RegionLines, 6'h0}, 1);
    direct_gap(0);
  end
  direct_access(pc_x, {region_x + LineW'(TriggerX), 6'h0}, 1);
  rev_write_after(3 + 7, RegCtrl, on & ~ctrl_enable(EngSpatial), write_edge);
  wait_cycles(20);
  for (int i = first_access; i < eng_accesses.size(); i++)
    if (eng_accesses[i].pc == pc_x) x_edge = eng_accesses[i].cycle;
  if (write_edge - x_edge != 7)
    test_fail($sformatf("disable %0d cycles after X's port cycle, planned 7", write_edge - x_edge));
  reg_write(RegCtrl, on);

  // X's region is touched again, and its generation then ends among 64 new ones
  direct_access(pc_x, {region_x + LineW'(TouchX), 6'h0}, 1);
  direct_gap(4);
  spatial_fill(filler_pc, refill, 64);
  wait_idle();

  // the buffered patterns reached the table, and X's generation kept the later touch, which
  // confirms its pattern
  foreach (pcs[g])
    spatial_replay($sformatf("buffered generation %0d", g), pcs[g],
                   replay + LineW'(g) * RegionLines, triggers[g], patterns[g], 64, 8);
  spatial_replay("generation X", pc_x, replay + LineW'(Kept) * RegionLines, TriggerX,
                 (RegionLines'(1) << TriggerX) | (RegionLines'(1) << TouchX), 64, 8);
endtask

// The correlation engine disabled in the cycle after a prediction, then the same line again
task automatic rev_disable_corr();
  int unsigned on = rev_ctrl(1 << EngCorr, 1, 0);
  logic [PcW-1:0] pc = 64'h0000_0000_8010_8000;
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] warm[$];
  logic [LineW-1:0] fresh = line_of(52'h1_2300_0000) + 46'h1B;
  int first;
  longint write_edge;
  longint m_edge = -1;
  bit succ_early;
  logic [LineW-1:0] seen[$];
  logic [LineW-1:0] expected[$];

  reg_write(RegCtrl, on);
  corr_static_row(1, 2);
  eng_sweep_done();

  // Lines the L2 will still hold, so that touching them later as hits empties the recent-line
  // filter without training the engine
  for (int i = 0; i < 40; i++) warm.push_back(line_of(52'h1_2200_0000) + LineW'(i) * 3 + 1);
  foreach (warm[i]) begin
    direct_access(pc, {warm[i], 6'h0}, 1);
    direct_gap(1);
  end

  // one pass learns every successor of a 40-line chain in one L2 set
  corr_chain(line_of(52'h1_2000_0000) + 46'h33, 40, chain);
  corr_walk(chain, 24, pc);
  wait_idle();

  // M = chain[0] predicts chain[1] when it leaves in p + 4, and the disable acts from p + 5
  first = eng_issues.size();
  direct_access(pc, {chain[0], 6'h0}, 1);
  rev_write_after(5, RegCtrl, on & ~ctrl_enable(EngCorr), write_edge);
  for (int i = eng_accesses.size() - 4; i < eng_accesses.size(); i++)
    if (i >= 0 && eng_accesses[i].line == chain[0]) m_edge = eng_accesses[i].cycle;
  if (write_edge - m_edge != 5)
    test_fail($sformatf("disable %0d cycles after M's port cycle, planned 5", write_edge - m_edge));

  // While the engine is off, misses in the chain's L2 set evict M, so that it misses again
  for (int i = 0; i < 17; i++) begin
    direct_access(pc, {chain[0] + LineW'(40 + i) * 46'h800, 6'h0}, 1);
    direct_gap(1);
  end
  wait_idle();
  succ_early = rev_issued_since(first, chain[1], EngCorr);
  $display("chain[1] %s around the disable", succ_early ? "issued" : "lost");
  reg_write(RegCtrl, on);

  // A fresh miss trains the entry of the newest history line, which is M if the history was
  // kept. Hits then push M out of the recent-line filter, and M predicts the fresh line ahead
  // of its old successor.
  direct_access(pc, {fresh, 6'h0}, 1);
  direct_gap(24);
  foreach (warm[i]) begin
    direct_access(pc, {warm[i], 6'h0}, 1);
    direct_gap(1);
  end
  wait_idle();
  first = eng_issues.size();
  direct_access(pc, {chain[0], 6'h0}, 1);
  wait_idle();
  eng_lines_from(first, EngCorr, seen);
  expected.push_back(fresh);
  if (!succ_early) expected.push_back(chain[1]);
  eng_compare_lines("M after the disable", seen, expected);
endtask

task automatic test_rev_disable_midop();
  l2.memory_latency = 30;
  set_exact(1);
  rev_disable_spatial();
  rev_disable_corr();
endtask
