task automatic test_rev1_level0_climb();
  localparam int EpochLength = 1024;
  localparam int LoopEpochs = 3;
  int level;
  int levels[LoopEpochs];
  longint used_before;
  real coverage[LoopEpochs];
  string text = "";

  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  reg_write(RegEpoch, EpochLength);
  reg_write(RegMeshceil, 32'h0000_0244);
  set_exact(1);
  mesh_value = 3;

  // two epochs under full mesh load, then a slow loop with one new line every 100 cycles
  direct_sweep(64'h0000_0000_8000_D040, 52'h0_1A00_0000, 8, 2 * EpochLength, 1, 0);
  direct_sweep(64'h0000_0000_8000_D144, 52'h0_1C00_0000, 128, LoopEpochs * EpochLength, 1, 100);

  // The load must fall in the cycle after the boundary, because every cycle of an epoch
  // counts towards its mesh ceiling.
  wait (perf_accesses >= 2 * EpochLength);
  mesh_value = 0;
  perf_check_levels("after the loaded epochs", level);
  if (level != 0) test_fail($sformatf("mesh load 3 left the stride engine at level %0d", level));

  used_before = l2.first_uses + l2.late_merges;
  for (int epoch = 0; epoch < LoopEpochs; epoch++) begin
    perf_wait_epoch(epoch + 3, EpochLength, 400_000);
    coverage[epoch] = perf_ratio(l2.first_uses + l2.late_merges - used_before, EpochLength);
    used_before = l2.first_uses + l2.late_merges;
    perf_check_levels($sformatf("after loop epoch %0d", epoch + 1), levels[epoch]);
    text = {text, $sformatf(" epoch %0d level %0d coverage %0.3f", epoch + 1, levels[epoch],
                            coverage[epoch])};
  end
  $display("figure: rev1_level0_climb mesh idle after level 0:%s", text);

  if (levels[LoopEpochs-2] == 0)
    test_fail($sformatf("still at level 0 after %0d idle epochs", LoopEpochs - 1));
  if (coverage[LoopEpochs-1] < PerfCoverageTarget)
    test_fail($sformatf("coverage %0.3f in the last loop epoch, target %0.2f",
                        coverage[LoopEpochs-1], PerfCoverageTarget));
endtask

// Level-0 sampling with a trigger on each lane in every cycle. With a shift of 1 every second
// trigger passes, so lane order decides which PC is ever prefetched.
task automatic test_rev1_level0_lanes();
  localparam int EpochLength = 1024;
  localparam int Pairs = 240;
  logic [PcW-1:0] pc_first = 64'h0000_0000_8000_D248;
  logic [PcW-1:0] pc_second = 64'h0000_0000_8000_D34C;
  logic [PaW-1:0] base_first = 52'h0_1D00_0000;
  logic [PaW-1:0] base_second = 52'h0_1D80_0000;
  int level;
  int issued_first = 0;
  int issued_second = 0;

  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  reg_write(RegEpoch, EpochLength);
  reg_write(RegMeshceil, 32'h0000_0244);
  reg_write(RegFbctl, (FbctlReset & ~32'h7000) | (1 << 12));
  mesh_value = 3;

  // two loaded epochs take the engine to level 0, where the ceiling keeps it
  direct_sweep(64'h0000_0000_8000_D040, 52'h0_1A00_0000, 8, 2 * EpochLength, 1, 0);
  wait_idle();
  perf_check_levels("after the loaded epochs", level);
  if (level != 0) test_fail($sformatf("mesh load 3 left the stride engine at level %0d", level));

  set_exact(1);
  for (int i = 0; i < Pairs; i++) begin
    direct_access(pc_first, base_first + PaW'(192 * i), 1);
    direct_access(pc_second, base_second - PaW'(320 * i), 1);
    direct_gap(3);
  end
  wait_idle();

  foreach (perf_line_issued[line]) begin
    if (line >= base_first[PaW-1:LineOffW] && line < base_first[PaW-1:LineOffW] + 46'h1000)
      issued_first++;
    if (line <= base_second[PaW-1:LineOffW] && line > base_second[PaW-1:LineOffW] - 46'h1000)
      issued_second++;
  end
  $display("figure: rev1_level0_lanes level-0 shift 1, %0d pairs of triggers: %0d lines issued for the lane 0 PC, %0d for the lane 1 PC",
           Pairs, issued_first, issued_second);
  if (issued_first + issued_second == 0) test_fail("nothing issued at level 0");
endtask
