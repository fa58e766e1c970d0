// Flushes with the L2 holding no prefetch of the block, as its contract asks, while the
// misses keep flowing. Returns the closing edge of the flush cycle.
task automatic sweep_flush_now(output longint flush_edge);
  longint start = cycle;
  l2.force_ready_low = 1;
  while (l2.held_total != 0) begin
    @(negedge clk);
    if (cycle - start > 5000) test_fail("the L2 did not drain");
  end
  reg_write(RegCmd, CmdFlush);
  flush_edge = cycle + 1;
  l2.force_ready_low = 0;
endtask

task automatic test_sweep_flush();
  logic [LineW-1:0] area = line_of(52'h0_9400_0000);
  logic [LineW-1:0] random_area = line_of(52'h2_0000_0000_0000);
  logic [LineW-1:0] chain[$];
  longint starts[$];
  longint flush_edge;
  int first_access;
  int first_issue;
  logic [31:0] value;
  logic [31:0] spatial_before, corr_before;

  l2.memory_latency = 30;
  reg_write(RegCtrl, sweep_ctrl());
  eng_sweep_done();
  sweep_train(area, chain);
  reg_read(cnt_eng(EngSpatial, CntIntakeDrop), spatial_before);
  reg_read(cnt_eng(EngCorr, CntIntakeDrop), corr_before);
  first_access = eng_accesses.size();
  first_issue  = eng_issues.size();

  // a flush in mid-traffic, and a second one while its sweep runs, which starts it again
  sweep_background(random_area, 4000);
  wait_cycles(rng.range(800, 1200));
  sweep_flush_now(flush_edge);
  starts.push_back(flush_edge);
  repeat (4) begin
    wait_cycles(rng.range(150, 350));
    read_status(value);
    if (!value[EngSweepBit])
      test_fail($sformatf("STATUS bit 8 clear %0d cycles after the flush", cycle - flush_edge));
  end
  sweep_flush_now(flush_edge);
  starts.push_back(flush_edge);
  sweep_poll("second flush", flush_edge + TableSweepCycles - 1);
  wait_traffic_done();
  wait_idle();

  sweep_check_drops("after two flushes", first_access, starts, spatial_before, corr_before);
  sweep_check_empty("after two flushes", area, chain, first_issue);
endtask
