task automatic dr6_strided_phase(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                 input int first_epoch, input int epochs, input int length,
                                 ref int levels[$]);
  int level;
  direct_sweep(pc, base, 64, epochs * length, 1, 6);
  for (int epoch = first_epoch; epoch < first_epoch + epochs; epoch++) begin
    perf_wait_epoch(epoch, length);
    perf_check_levels($sformatf("after epoch %0d", epoch), level);
    levels.push_back(level);
  end
endtask

task automatic test_dr6_adaptive();
  localparam int EpochLength = 1024;
  logic [PcW-1:0] pcs[4] = '{64'h8000_B400, 64'h8000_B504, 64'h8000_B608, 64'h8000_B70C};
  int levels[$];
  int level;
  int queued = 0;
  int run = 0;
  bit rose = 0;
  bit fell = 0;
  string text = "";

  // Prefetches 16 or 32 lines ahead at one line every 6 cycles are late against 200 cycles
  // of memory, so accurate strided epochs climb. The L2 gets enough MSHRs to never stall.
  perf_fresh(200);
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 64;
  reg_write(RegEpoch, EpochLength);

  // STRIDED, EXACT
  set_exact(1);
  dr6_strided_phase(64'h8000_B040, 52'h0_1200_0000, 1, 2, EpochLength, levels);
  wait_idle();
  check_exact_clean();
  set_exact(0);

  // RANDOM SHORT RUNS
  while (queued < 2 * EpochLength) begin
    logic [PaW-1:0] base = 52'h0_1400_0000 + PaW'(rng.range(0, 32767)) * 64;
    longint stride = 64 * rng.range(1, 16) * (rng.chance(500) ? -1 : 1);
    int length = rng.range(3, 5);
    for (int i = 0; i < length && queued < 2 * EpochLength; i++) begin
      direct_access(pcs[run % 4], base + PaW'(stride * i), 1);
      direct_gap(5);
      queued++;
    end
    run++;
  end
  for (int epoch = 3; epoch <= 4; epoch++) begin
    perf_wait_epoch(epoch, EpochLength);
    perf_check_levels($sformatf("after epoch %0d", epoch), level);
    levels.push_back(level);
  end
  wait_idle();

  // STRIDED AGAIN, EXACT TO THE END
  reg_write(RegCmd, CmdClearCounters);
  set_exact(1);
  dr6_strided_phase(64'h8000_B040, 52'h0_1600_0000, 5, 2, EpochLength, levels);
  wait_idle();
  perf_check_levels("at the end", level);

  for (int i = 0; i < levels.size(); i++) begin
    int previous = i == 0 ? int'(ResetLevel) : levels[i-1];
    if (levels[i] > previous) rose = 1;
    if (levels[i] < previous) fell = 1;
    text = {text, $sformatf(" %0d", levels[i])};
  end
  $display("figure: dr6_adaptive stride levels after epochs 1 to %0d:%s (LEVELS equal to the model after every epoch)",
           levels.size(), text);
  if (!rose || !fell) test_fail($sformatf("levels%s never moved both ways", text));
endtask
