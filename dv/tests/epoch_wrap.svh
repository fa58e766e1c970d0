// Sends count accesses, two a cycle after a first cycle with one, so that with an even epoch
// length every epoch ends on lane 0 while lane 1 carries the next epoch's first access.
task automatic epoch_traffic(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                             input int count);
  direct_access(pc, base, 1);
  direct_gap(0);
  for (int i = 1; i < count; i++) direct_access(pc, base + PaW'(64 * i), 1);
  wait_traffic_done(4_000_000);
  wait_idle();
endtask

task automatic test_epoch_wrap();
  logic [31:0] value;
  longint start;
  int count;

  l2.demand_mshrs = 1 << 20;

  // epoch of 1,024 with lane straddles
  reg_write(RegEpoch, 1024);
  count = 5 * 1024 + 301;
  start = l2.demand_accesses;
  epoch_traffic(64'h8000_A000, 52'h0_1400_0000, count);
  reg_read(CntDemand, value);
  if (value != l2.demand_accesses - start)
    test_fail($sformatf("demand counter %0d, %0d sent", value, l2.demand_accesses - start));
  reg_read(CntEpoch, value);
  if (value != 5) test_fail($sformatf("%0d epochs of 1,024 after %0d accesses", value, count));
  reg_read(RegLevels, value);

  // epoch of 65,536 over two ends, with the 16-bit count wrapping inside each
  reset_dut(3);
  reg_write(RegEpoch, 65536);
  count = 2 * 65536 + 77;
  start = l2.demand_accesses;
  epoch_traffic(64'h8000_A104, 52'h0_1800_0000, count);
  reg_read(CntDemand, value);
  if (value != l2.demand_accesses - start)
    test_fail($sformatf("demand counter %0d, %0d sent", value, l2.demand_accesses - start));
  reg_read(CntEpoch, value);
  if (value != 2) test_fail($sformatf("%0d epochs of 65,536 after %0d accesses", value, count));
  reg_read(RegLevels, value);
endtask
