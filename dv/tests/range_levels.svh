// Every engine adaptive and driven to level 0 and to level 4 by thresholds at their ends, then
// back down by a mesh ceiling of 0. Rows differ by level, so the level shows in the requests,
// and LEVELS and the epoch registers are read after every epoch.
task automatic range_levels_until(input string phase, input int target, input int max_epochs,
                                  inout int epoch, input logic [PaW-1:0] base);
  int levels[NumEngines];
  bit reached;
  string text;
  for (int n = 0; n < max_epochs; n++) begin
    regs_mixed_traffic(7, base + PaW'(n) * 52'h400_0000);
    epoch++;
    regs_wait_epoch(epoch, 1024);
    regs_epoch_snapshot($sformatf("%s, epoch %0d", phase, epoch), levels);
    reached = 1;
    text = "";
    foreach (levels[engine]) begin
      text = {text, $sformatf(" %0d", levels[engine])};
      if (levels[engine] != target) reached = 0;
    end
    $display("%s: levels after epoch %0d:%s", phase, epoch, text);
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
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 1 << 20;
  regs_wait_sweep();
  reset_dut(3);
  regs_wait_sweep();
  reg_write(RegEpoch, 1024);
  for (int engine = 0; engine < NumEngines; engine++)
    for (int level = 0; level < NumLevels; level++)
      reg_write(reg_eng_level(engine, level), row(1 + 15 * level, 1 + level, 1));

  // accurate only when every request is used, one sample is enough
  reg_write(RegFbctl, FbctlReset & ~32'h3FF | 32'h1);
  reg_write(RegFbthr, 32'hFFFF_FFFF);
  range_levels_until("thresholds 255", 0, 8, epoch, 52'h30_0000_0000);

  // accurate and late with a single late merge, against a slow memory
  l2.memory_latency = 250;
  reg_write(RegFbthr, 32'hFF00_0000);
  range_levels_until("thresholds 0", 4, 10, epoch, 52'h31_0000_0000);

  // a ceiling of 0 for every mesh load takes one level an epoch
  reg_write(RegMeshceil, 0);
  range_levels_until("mesh ceiling 0", 0, 6, epoch, 52'h32_0000_0000);
endtask
