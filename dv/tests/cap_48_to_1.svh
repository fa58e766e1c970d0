task automatic test_cap_48_to_1();
  logic [31:0] value;
  logic [31:0] previous;
  longint issued_before;

  l2.memory_latency = 400;
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 1 << 20;
  direct_sweep(64'h8000_F000, 52'h0_1900_0000, 64, 1500, 1, 1);
  direct_sweep(64'h8000_F104, 52'h0_1A00_0000, 128, 1500, 1, 1);
  while (l2.held_total < 40) @(negedge clk);

  reg_write(RegIssue, issue_value(1, 1, 4));
  wait_cycles(3);
  cap_check = 1;
  issued_before = issued_count;
  read_status(previous);
  while (previous[5:0] > 1) begin
    read_status(value);
    if (value[5:0] > previous[5:0])
      test_fail($sformatf("in flight rose from %0d to %0d above the cap", previous[5:0],
                          value[5:0]));
    previous = value;
  end
  wait_traffic_done();
  wait_idle();
  cap_check = 0;
  if (issued_count == issued_before) test_fail("nothing issued at cap 1");
endtask
