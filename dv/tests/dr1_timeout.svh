task automatic test_dr1_timeout();
  logic [PaW-1:0] slow_page = 52'h0_0770_0000;
  logic [31:0] value;
  longint start;

  l2.prefetch_mshrs = 64;
  l2.slow_first = slow_page[PaW-1:LineOffW];
  l2.slow_last = slow_page[PaW-1:LineOffW] + 63;
  l2.slow_latency = 3000;
  reg_write(RegAge, age_value(32, 10));

  // slow lines, then enough fast issues to push them out of the recent-issue filter
  direct_sweep(64'h8000_6000, slow_page, 64, 8, 0, 3);
  direct_gap(100);
  direct_sweep(64'h8000_6104, 52'h0_0880_0000, 64, 192, 0, 2);
  while (core.direct.size() > 0) @(negedge clk);

  // token count with only the slow prefetches held
  start = cycle;
  while (!(l2.held_total == l2.held_slow() && l2.events.size() == 0 && !issue_valid)) begin
    @(negedge clk);
    if (cycle - start > 2000) test_fail("fast prefetches did not finish");
  end
  wait_cycles(20);
  read_status(value);
  $display("held by the L2 %0d, STATUS in flight %0d", l2.held_total, value[5:0]);
  if (l2.held_slow() == 0) test_fail("no slow prefetch in flight");
  if (value[5:0] != l2.held_total)
    test_fail($sformatf("STATUS shows %0d in flight, the L2 holds %0d", value[5:0],
                        l2.held_total));
  if (!value[StatusTimeoutBit]) test_fail("timeout status not set");

  // the same lines predicted again by another PC while still in flight
  direct_sweep(64'h8000_6208, slow_page, 64, 8, 0, 3);
  wait_idle();

  reg_read(CntTimeout, value);
  $display("timeouts %0d, slow prefetches %0d sent to memory", value, l2.slow_started);
  if (value != l2.slow_started)
    test_fail($sformatf("%0d timeouts for %0d slow prefetches", value, l2.slow_started));
  read_status(value);
  if (!value[StatusTimeoutBit]) test_fail("timeout status not sticky");
  reg_write(RegCmd, CmdClearTimeout);
  read_status(value);
  if (value[StatusTimeoutBit]) test_fail("timeout status not cleared");
endtask
