// Every engine adaptive and driven to level 0 and to level 4 by thresholds at their ends, then
// back down by a mesh ceiling of 0. Rows differ by level, so the level shows in the requests,
// and LEVELS and the epoch registers are read after every epoch.
localparam int RangeLevelsGap = 3;  // cycles from one access to the next
localparam int RangeLevelsPause = 300;  // empty cycles between two engines' traffic
localparam int RangeLevelsCorrLines = 64;

// One block of traffic for each engine in turn, a pause after each part so that the requests
// of one part have filled before the next part starts. A busy in-flight table would otherwise
// hold every stream request back until its demand has passed, and the stream engine would
// never see a late merge. The correlation loop is longer than the largest distance below level
// 4 (46), so at every level some recorded successor lies in the loop and is demanded again.
task automatic range_levels_traffic(input int blocks, input logic [PaW-1:0] base,
                                    input logic [LineW-1:0] corr_lines[$]);
  for (int block = 0; block < blocks; block++) begin
    logic [PaW-1:0] block_base = base + PaW'(block) * 52'h10_0000;
    regs_stride_traffic(64'h8000_A000, block_base, 48, 1, RangeLevelsGap, 192);
    direct_gap(RangeLevelsPause);
    regs_stream_traffic(block_base + 52'h8_0000, 32, 1, RangeLevelsGap);
    direct_gap(RangeLevelsPause);
    regs_spatial_traffic(64'h8000_C000, block_base + 52'h4_0000, 4, 1, RangeLevelsGap);
    direct_gap(RangeLevelsPause);
    regs_corr_traffic(corr_lines, 1, RangeLevelsGap);
    direct_gap(RangeLevelsPause);
  end
endtask

// Counts of the epoch just ended, from the epoch registers
task automatic range_levels_counts(output string text);
  logic [31:0] issued, useful, late;
  text = "";
  for (int engine = 0; engine < NumEngines; engine++) begin
    reg_read(reg_epoch(engine, 0), issued);
    reg_read(reg_epoch(engine, 4), useful);
    reg_read(reg_epoch(engine, 8), late);
    text = {text, $sformatf(" %s I %0d U %0d La %0d,", regs_engine_name(engine), issued, useful,
                            late)};
  end
endtask

task automatic range_levels_until(input string phase, input int target, input int max_epochs,
                                  inout int epoch, input logic [PaW-1:0] base,
                                  input logic [LineW-1:0] corr_lines[$]);
  int levels[NumEngines];
  bit reached;
  string text;
  string counts;
  for (int n = 0; n < max_epochs; n++) begin
    range_levels_traffic(6, base + PaW'(n) * 52'h400_0000, corr_lines);
    epoch++;
    regs_wait_epoch(epoch, 1024);
    regs_epoch_snapshot($sformatf("%s, epoch %0d", phase, epoch), levels);
    range_levels_counts(counts);
    reached = 1;
    text = "";
    foreach (levels[engine]) begin
      text = {text, $sformatf(" %0d", levels[engine])};
      if (levels[engine] != target) reached = 0;
    end
    $display("%s: levels after epoch %0d:%s (counts%s)", phase, epoch, text, counts);
    if (reached) break;
  end
  core.direct.delete();
  wait_idle();
  if (!reached)
    test_fail($sformatf("%s: levels%s after %0d epochs, expected %0d for every engine", phase,
                        text, max_epochs, target));
endtask

task automatic test_range_levels();
  int epoch = 0;
  logic [LineW-1:0] corr_lines[$];
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 1 << 20;
  regs_wait_sweep();
  reset_dut(3);
  regs_wait_sweep();
  reg_write(RegEpoch, 1024);
  for (int engine = 0; engine < NumEngines; engine++)
    for (int level = 0; level < NumLevels; level++)
      reg_write(reg_eng_level(engine, level), row(1 + 15 * level, 1 + level, 1));
  regs_corr_lines(RangeLevelsCorrLines, 'h155, corr_lines);

  // accurate only when every request is used, one sample is enough
  reg_write(RegFbctl, FbctlReset & ~32'h3FF | 32'h1);
  reg_write(RegFbthr, 32'hFFFF_FFFF);
  range_levels_until("thresholds 255", 0, 8, epoch, 52'h30_0000_0000, corr_lines);

  // accurate and late with a single late merge, against a slow memory
  l2.memory_latency = 250;
  reg_write(RegFbthr, 32'hFF00_0000);
  range_levels_until("thresholds 0", 4, 10, epoch, 52'h31_0000_0000, corr_lines);

  // a ceiling of 0 for every mesh load takes one level an epoch
  reg_write(RegMeshceil, 0);
  range_levels_until("mesh ceiling 0", 0, 6, epoch, 52'h32_0000_0000, corr_lines);
endtask
