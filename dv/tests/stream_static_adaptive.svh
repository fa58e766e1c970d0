// One epoch of traffic of the given kind, then LEVELS against the model. Long sweeps against
// slow memory are accurate and late, short streams of three misses are mostly useless.
task automatic stream_sa_epoch(input int epoch, input bit accurate, input int length,
                               input logic [LineW-1:0] region, output int level);
  int stride_level;
  if (accurate) begin
    stream_sweep(region + 46'h100, 1, length, 1, 6);
  end else begin
    for (int n = 0; n < length / 3; n++) stream_sweep(region + LineW'(n) * 46'h40, 1, 3, 1, 2);
    stream_sweep(region + 46'h7F00, 1, length % 3, 1, 2);
  end
  perf_wait_epoch(epoch, length);
  stream_check_levels($sformatf("after epoch %0d", epoch), stride_level, level);
endtask

task automatic test_stream_static_adaptive();
  localparam int EpochLength = 1024;
  int unsigned stream_adaptive = (CtrlReset | ctrl_enable(EngStream)) & ~ctrl_enable(EngStride);
  int unsigned stream_static = stream_adaptive & ~ctrl_adaptive(EngStream);
  bit accurate[10] = '{1, 1, 0, 0, 0, 0, 1, 1, 0, 0};
  bit adaptive[10] = '{1, 1, 0, 0, 1, 1, 0, 0, 1, 1};
  int levels[10];
  int stride_level;
  int level;
  longint issued_before;
  int previous = ResetLevel;
  bit rose = 0;
  bit fell = 0;
  string text = "";

  perf_fresh(200);
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs   = 1 << 20;
  reg_write(RegEpoch, EpochLength);
  reg_write(reg_eng_static(EngStream), row(8, 2, 1));

  foreach (accurate[epoch]) begin
    reg_write(RegCtrl, adaptive[epoch] ? stream_adaptive : stream_static);
    stream_sa_epoch(epoch + 1, accurate[epoch], EpochLength, line_of(52'h0_5000_0000
                    ) + LineW'(epoch) * 46'h8000, levels[epoch]);
    if (!adaptive[epoch] && levels[epoch] != previous)
      test_fail($sformatf(
                "static stream engine moved from level %0d to %0d in epoch %0d",
                previous,
                levels[epoch],
                epoch + 1
                ));
    if (adaptive[epoch] && levels[epoch] > previous) rose = 1;
    if (adaptive[epoch] && levels[epoch] < previous) fell = 1;
    previous = levels[epoch];
    text = {text, $sformatf(" %0d", levels[epoch])};
  end
  wait_idle();

  // At level 0 one trigger in sixteen passes, each with one line, which exact mode checks. The
  // first 16 accesses of the epoch are single misses, because level 0 applies from the 16th.
  // The counters are cleared of the drops of the epochs before, as exact mode needs them zero.
  issued_before = stream_issued_by[EngStream];
  reg_write(RegCmd, CmdClearCounters);
  set_exact(1);
  stream_sweep(line_of(52'h0_5000_0000) + LineW'(11) * 46'h8000, 46'h100, 16, 1, 2);
  stream_sweep(line_of(52'h0_5000_0000) + LineW'(10) * 46'h8000, 1, 200, 1, 6);
  wait_idle();
  stream_check_levels("after the level-0 sweep", stride_level, level);
  $display(
      "figure: stream_static_adaptive stream levels after epochs 1 to 10:%s (adaptive in epochs 1, 2, 5, 6, 9 and 10), %0d requests for 200 accesses at level 0",
      text, stream_issued_by[EngStream] - issued_before);
  if (!rose || !fell) test_fail($sformatf("stream levels%s never moved both ways", text));
  if (levels[9] != 0)
    test_fail($sformatf("stream level %0d after two more useless epochs", levels[9]));
  if (stream_issued_by[EngStream] - issued_before == 0 ||
      stream_issued_by[EngStream] - issued_before > 200 / 16 + 1)
    test_fail(
        $sformatf(
        "%0d requests for 200 accesses at level 0", stream_issued_by[EngStream] - issued_before));
endtask
