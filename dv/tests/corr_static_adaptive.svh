// Probes are chain lines that no earlier probe names as a successor and that name no earlier
// probe, so that none of them is prefetched before it is probed.
function automatic void corr_sa_probes(input logic [LineW-1:0] first_order[$],
                                       input logic [LineW-1:0] second_order[$], input int count,
                                       output logic [LineW-1:0] probes[$]);
  bit taken[logic [LineW-1:0]];
  bit recent_prefetch[logic [LineW-1:0]];
  logic [LineW-1:0] next_of[2][logic [LineW-1:0]];
  for (int i = 0; i + 1 < first_order.size(); i++) next_of[0][first_order[i]] = first_order[i+1];
  for (int i = 0; i + 1 < second_order.size(); i++) next_of[1][second_order[i]] = second_order[i+1];
  // lines that the last 20 accesses of the second pass prefetched, which the L2 set still holds
  for (int i = second_order.size() - 20; i < second_order.size(); i++)
  if (next_of[0].exists(second_order[i])) recent_prefetch[next_of[0][second_order[i]]] = 1;
  probes.delete();
  // Only the older part of the last pass, which the L2 set has evicted. The recent-line filter
  // keeps the repeats among the first lines of the second pass from the engine, which trains
  // their neighbours as successors of each other, so the probes start after them.
  for (int i = RecentLineDepth; i < second_order.size() - 20 && probes.size() < count; i++) begin
    logic [LineW-1:0] line = second_order[i];
    bit clash = recent_prefetch.exists(line);
    for (int o = 0; o < 2; o++)
    if (next_of[o].exists(line) && taken.exists(next_of[o][line])) clash = 1;
    foreach (taken[other])
    for (int o = 0; o < 2; o++)
    if (next_of[o].exists(other) && next_of[o][other] == line) clash = 1;
    if (clash) continue;
    probes.push_back(line);
    taken[line] = 1;
  end
endfunction

task automatic corr_sa_probe(input logic [LineW-1:0] probes[$], input int first, input int count);
  for (int i = first; i < first + count; i++) begin
    direct_access(64'h0000_0000_8004_0000, {probes[i], 6'h0}, 1);
    direct_gap(24);
  end
  wait_idle();
endtask

// The last epoch's counts judge the engine inaccurate, so its fall is not the one of an engine
// with too few samples.
task automatic corr_sa_check_inaccurate(input string where, input int samples,
                                        input int accuracy_low);
  logic [31:0] issued, useful;
  reg_read(EpEngineBase + 'h10 * EngCorr + EpIssued, issued);
  reg_read(EpEngineBase + 'h10 * EngCorr + EpUseful, useful);
  if (issued < samples || useful * 256 >= accuracy_low * issued)
    test_fail($sformatf("%s: %0d issued and %0d useful", where, issued, useful));
endtask

task automatic test_corr_static_adaptive();
  localparam int EpochLength = 1024;
  localparam int Probes = 8;
  logic [PcW-1:0] pad_pc = 64'h0000_0000_8004_7808;
  logic [PaW-1:0] pad_addr = 52'h0_8700_0040;
  int unsigned adaptive = (CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(
      EngCorr
  ) | ctrl_adaptive(
      EngCorr
  );
  int unsigned static_mode = adaptive & ~ctrl_adaptive(EngCorr);
  logic [LineW-1:0] first_order[$];
  logic [LineW-1:0] second_order[$];
  logic [LineW-1:0] probes[$];
  logic [LineW-1:0] flush_lines[$];
  int first_access, first_issue;

  // Degree 2 at level 2 and in the static row, degree 1 below, so the row in use shows in the
  // number of successors. Four samples judge an epoch, level 0 passes every trigger, and an
  // accuracy of one half is enough to climb.
  l2.memory_latency = 30;
  reg_write(RegCtrl, static_mode);
  reg_write(RegEpoch, EpochLength);
  reg_write(RegFbctl, (1024 << 16) | (0 << 12) | 4);
  reg_write(RegFbthr, (64 << 24) | (32 << 16) | (64 << 8) | 128);
  reg_write(reg_eng_static(EngCorr), row(1, 2, 1));
  reg_write(reg_eng_level(EngCorr, 2), row(1, 2, 1));
  reg_write(reg_eng_level(EngCorr, 1), row(1, 1, 1));
  reg_write(reg_eng_level(EngCorr, 0), row(1, 1, 1));
  eng_corr_distance = 1;
  eng_corr_degree   = 2;
  eng_sweep_done();
  set_exact(1);
  first_access = eng_accesses.size();
  first_issue  = eng_issues.size();

  // epoch 1, static: two orders of one chain give every entry two successors. The chain is
  // longer than an L2 set, so every pass misses.
  corr_spread_lines(line_of(52'h0_8600_0000) + 46'h6B, line_of(pad_addr), 128, first_order);
  second_order = first_order;
  for (int i = second_order.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    logic [LineW-1:0] swap = second_order[i];
    second_order[i] = second_order[j];
    second_order[j] = swap;
  end
  corr_sa_probes(first_order, second_order, 3 * Probes, probes);
  if (probes.size() < 3 * Probes) test_fail($sformatf("only %0d probe lines", probes.size()));
  corr_walk(first_order);
  corr_walk(second_order);

  // The second walk loads successors that the probes propose again. A second chain walked
  // twice loads more lines than the recent-issue filter holds, so that no probe candidate is
  // dropped there and each probe epoch is sampled.
  corr_spread_lines(line_of(52'h0_8680_0000) + 46'h2B, line_of(pad_addr), 72, flush_lines);
  corr_walk(flush_lines);
  corr_walk(flush_lines);
  eng_pad_to(EpochLength, pad_pc, pad_addr);
  eng_check_level("after the static epoch 1", EngCorr, 2);

  // epoch 2, adaptive at level 2: probes whose successors are never used
  reg_write(RegCtrl, adaptive);
  eng_pad_to(EpochLength + 20, pad_pc, pad_addr);
  corr_sa_probe(probes, 0, Probes);
  eng_pad_to(2 * EpochLength, pad_pc, pad_addr);
  eng_check_level("after epoch 2", EngCorr, 1);
  corr_sa_check_inaccurate("after epoch 2", 4, 64);

  // epoch 3, static: the static row, and the level stays
  reg_write(RegCtrl, static_mode);
  eng_pad_to(2 * EpochLength + 20, pad_pc, pad_addr);
  corr_sa_probe(probes, Probes, Probes);
  eng_pad_to(3 * EpochLength, pad_pc, pad_addr);
  eng_check_level("after the static epoch 3", EngCorr, 1);

  // epoch 4, adaptive at level 1
  reg_write(RegCtrl, adaptive);
  eng_pad_to(3 * EpochLength + 20, pad_pc, pad_addr);
  eng_corr_degree = 1;
  corr_sa_probe(probes, 2 * Probes, Probes);
  eng_pad_to(4 * EpochLength, pad_pc, pad_addr);
  eng_check_level("after epoch 4", EngCorr, 0);
  corr_sa_check_inaccurate("after epoch 4", 4, 64);

  // epochs 5 and 6 at level 0: the second order again, whose successors are used. The engine
  // fell at the end of epoch 4, so it climbs only at the second end at level 0.
  for (int epoch = 5; epoch <= 6; epoch++) begin
    eng_pad_to((epoch - 1) * EpochLength + 20, pad_pc, pad_addr);
    corr_walk(second_order);
    eng_pad_to(epoch * EpochLength, pad_pc, pad_addr);
    eng_check_level($sformatf("after epoch %0d", epoch), EngCorr, epoch == 5 ? 0 : 1);
  end

  corr_check("six epochs", first_access, first_issue);
endtask
