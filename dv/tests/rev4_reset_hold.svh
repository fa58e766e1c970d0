bit     rev4_watch;
longint rev4_taken_while_stale;
longint rev4_stalled_cycles;
int     rev4_peak_held;

task automatic rev4_reset_watch();
  while (rev4_watch) begin
    @(posedge clk);
    if (rst_ni && issue_valid && issue_ready && l2.stale_pending > 0) rev4_taken_while_stale++;
    if (rst_ni && issue_valid && !issue_ready) rev4_stalled_cycles++;
    if (l2.held_total - l2.stale_pending > rev4_peak_held)
      rev4_peak_held = l2.held_total - l2.stale_pending;
  end
endtask

task automatic test_rev4_reset_hold();
  logic [PcW-1:0] pc = 64'h0000_0000_8000_F040;
  logic [PaW-1:0] base = 52'h0_2000_0000;
  logic [31:0] value, spurious;
  longint start;
  int stale;
  bit discard = $test$plusargs("rev4_discard");
  string variant = "sent";

  perf_fresh(3000);
  l2.prefetch_mshrs = 64;
  l2.discard_stale = discard;
  direct_sweep(pc, base, 64, 300, 1, 4);
  start = cycle;
  while (l2.held_total < (discard ? 40 : int'(MaxInflight))) begin
    @(negedge clk);
    if (cycle - start > 5000)
      test_fail($sformatf("the L2 holds only %0d prefetches", l2.held_total));
  end

  // The discarding variant also resets with a request waiting in the output register.
  if (discard) begin
    variant = "discarded, output register loaded";
    l2.queue_depth = 0;
    start = cycle;
    while (!(issue_valid && !issue_ready)) begin
      @(negedge clk);
      if (cycle - start > 500) test_fail("output register never loaded during the stall");
    end
  end

  // reset the block alone and run the same sweep again from its start
  core.hold = 1;
  reset_dut(5);
  l2.queue_depth = 8;
  stale = l2.stale_pending;
  if (stale < 40) test_fail($sformatf("%0d prefetches held across the reset", stale));
  core.direct.delete();
  direct_sweep(pc, base, 64, 300, 1, 4);
  core.hold = 0;

  rev4_watch = 1;
  fork
    rev4_reset_watch();
  join_none
  while (core.direct.size() > 0 || l2.stale_pending > 0) begin
    wait_cycles(101);
    read_status(value);
  end
  wait_idle(200_000);
  rev4_watch = 0;
  wait_cycles(2);

  reg_read(CntSpurious, spurious);
  $display("figure: rev4_reset_hold %0d prefetches held at the reset (fill dones %s), spurious fill dones %0d, %0d cycles with a request waiting for ready, %0d taken while stale ones were held, peak %0d held after the reset",
           stale, variant, spurious,
           rev4_stalled_cycles, rev4_taken_while_stale, rev4_peak_held);

  if (rev4_taken_while_stale != 0)
    test_fail($sformatf("%0d requests taken while the L2 still held stale prefetches",
                        rev4_taken_while_stale));
  if (spurious != (discard ? 0 : stale))
    test_fail($sformatf("spurious counter %0d, %0d fill dones arrived after the reset", spurious,
                        discard ? 0 : stale));
  if (rev4_peak_held > MaxInflight)
    test_fail($sformatf("%0d held after the reset", rev4_peak_held));
endtask
