task automatic test_reset_mid_traffic();
  logic [PcW-1:0] pc = 64'h0000_0000_8000_2040;
  logic [31:0] value;
  logic err;
  longint demand_before;
  logic first_pready;
  int held_target = DefaultCfg.InflightEntries < 12 ? DefaultCfg.InflightEntries : 12;

  l2.memory_latency = 150;
  l2.discard_stale = rng.chance(500);
  $display("stale fill dones are %s", l2.discard_stale ? "discarded" : "sent");

  direct_sweep(pc, 52'h0_0890_0000, 64, 400, 1, 2);
  while (l2.held_total < held_target) @(negedge clk);

  // assert reset between clock edges while prefetches are in flight
  @(negedge clk);
  #(rng.range(1, 4));
  core.hold = 1;
  rst_ni = 0;
  repeat (rng.range(2, 6)) @(negedge clk);
  if (l2.stale_pending == 0) test_fail("no prefetch in flight across the reset");

  // training access and APB setup in the first cycle after reset
  core.direct.delete();
  direct_access(pc + 64'h100, 52'h0_0990_0000, 1);
  direct_sweep(pc, 52'h0_0890_0000 + 64 * 40, 64, 300, 1, 2);
  while (!l2.demand_mshr_free()) @(negedge clk);
  core.hold = 0;
  demand_before = l2.demand_accesses;
  @(negedge clk);
  rst_ni = 1;
  apb_transfer(0, ApbAddrW'(CntDemand), 0, 4'h0, 3'b000, value, err, 0);
  if (err) test_fail("PSLVERR on the first transfer after reset");
  if (train_cycle[0] != cycle - 1)
    test_fail("no training access in the first cycle after reset");
  first_pready = pready_first_cycle;

  wait_traffic_done();
  wait_idle();
  if (l2.stale_pending != 0) test_fail("stale prefetches left");
  reg_read(CntDemand, value);
  if (value != l2.demand_accesses - demand_before)
    test_fail($sformatf("demand counter %0d, %0d accesses after reset", value,
                        l2.demand_accesses - demand_before));
  if (first_pready !== 1'b1) test_fail("PREADY low in the first cycle after reset");
endtask
