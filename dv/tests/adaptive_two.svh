// Two engines adaptive and two static at once, over epochs whose traffic is alternately used
// and useless. After every epoch LEVELS is compared field by field with the model, and the epoch
// registers through the scoreboard. Static engines keep their level, and both adaptive engines
// must move.
task automatic test_adaptive_two();
  localparam int EpochLength = 1024;
  localparam int Epochs = 10;
  bit useful[Epochs] = '{1, 1, 0, 0, 0, 1, 1, 1, 0, 0};
  int unsigned adaptive = (1 << EngStride) | (1 << EngSpatial);
  int levels[NumEngines];
  int first[NumEngines];
  bit moved[NumEngines];
  string text = "";

  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 1 << 20;
  regs_wait_sweep();
  reset_dut(3);
  regs_wait_sweep();
  reg_write(RegEpoch, EpochLength);
  reg_write(RegCtrl, regs_ctrl('hF, adaptive));
  reg_write(RegFbctl, FbctlReset & ~32'h3FF | 32'h4);

  for (int epoch = 1; epoch <= Epochs; epoch++) begin
    logic [PaW-1:0] base = 52'h40_0000_0000 + PaW'(epoch) * 52'h400_0000;
    if (useful[epoch-1]) begin
      // slow memory makes the used requests late as well
      l2.memory_latency = 200;
      regs_mixed_traffic(7, base);
    end else begin
      // short runs confirm once and move on, so their requests are never used
      l2.memory_latency = 60;
      for (int run = 0; run < 400; run++) begin
        logic [PaW-1:0] start = base + PaW'(run) * 52'h2_0000;
        regs_stride_traffic(64'h8000_A000, start, 3, 1, 2, 256);
        direct_access(64'h8000_C000, start + 52'h1_0000 + 52'(64 * (run % 32)), 1);
      end
    end
    regs_wait_epoch(epoch, EpochLength);
    regs_epoch_snapshot($sformatf("epoch %0d", epoch), levels);
    core.direct.delete();
    text = {text, $sformatf(" | epoch %0d", epoch)};
    foreach (levels[engine]) begin
      text = {text, $sformatf(" %0d", levels[engine])};
      if (epoch == 1) first[engine] = ResetLevel;
      if (levels[engine] != first[engine]) moved[engine] = 1;
    end
    wait_idle();
  end
  $display("figure: adaptive_two levels of stride, stream, spatial, correlation%s", text);

  for (int engine = 0; engine < NumEngines; engine++) begin
    bit is_adaptive = (adaptive >> engine) & 1;
    if (!is_adaptive && moved[engine])
      test_fail($sformatf("static %s engine left level %0d", regs_engine_name(engine), ResetLevel));
    if (is_adaptive && !moved[engine])
      test_fail($sformatf("adaptive %s engine never left level %0d", regs_engine_name(engine),
                          ResetLevel));
  end
endtask
