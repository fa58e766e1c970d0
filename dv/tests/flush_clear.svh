task automatic test_flush_clear();
  logic [31:0] value;
  longint start;

  l2.ready_mode = 1;
  l2.ready_low_per_mille = 300;
  direct_sweep(64'h8001_2000, 52'h0_1C00_0000, 64, 1500, 1, 2);
  direct_sweep(64'h8001_2104, 52'h0_1D00_0000, -128, 1000, 0, 3);

  for (int i = 0; i < 8; i++) begin
    wait_cycles(rng.range(100, 300));

    // The L2 may be flushed only while it holds no prefetch of the block. Training pauses
    // first so that no trigger reaches the queue after the flush and the count is stable.
    core.hold = 1;
    l2.force_ready_low = 1;
    wait_cycles(12);
    start = cycle;
    while (l2.held_total != 0) begin
      @(negedge clk);
      if (cycle - start > 5000) test_fail("the L2 did not drain");
    end
    reg_write(RegCmd, CmdFlush);
    read_status(value);
    if (value[5:0] != (issue_valid ? 1 : 0))
      test_fail($sformatf("%0d in flight after a flush, output register valid %0d", value[5:0],
                          issue_valid));
    l2.force_ready_low = 0;
    core.hold = 0;

    if (i % 3 == 1) reg_write(RegCmd, CmdClearCounters);
  end
  wait_traffic_done();
endtask
