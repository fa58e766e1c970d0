task automatic test_sweep_reset();
  logic [LineW-1:0] area = line_of(52'h0_9000_0000);
  logic [LineW-1:0] random_area = line_of(52'h1_0000_0000_0000);
  logic [LineW-1:0] chain[$];
  longint starts[$];
  longint first_edge;
  int first_access;
  int first_issue;

  l2.memory_latency = 30;
  reg_write(RegCtrl, sweep_ctrl());
  eng_sweep_done();
  sweep_train(area, chain);

  // reset between edges with misses flowing, which go on through the sweep
  sweep_background(random_area, 3000);
  wait_cycles(rng.range(800, 1200));
  @(negedge clk);
  #(rng.range(1, 4));
  rst_ni = 0;
  repeat (rng.range(2, 6)) @(negedge clk);
  rst_ni = 1;
  first_edge = cycle + 1;
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();
  reg_write(RegCtrl, sweep_ctrl());
  sweep_poll("after reset", first_edge + TableSweepCycles - 1);
  wait_traffic_done();
  wait_idle();

  starts.push_back(first_edge);
  sweep_check_drops("after reset", first_access, starts);
  sweep_check_empty("after reset", area, chain, first_issue);
endtask
