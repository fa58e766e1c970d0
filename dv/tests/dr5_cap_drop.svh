bit     dr5_watch;
bit     dr5_drained;
longint dr5_loads;
longint dr5_peak_after_drain;

// A load of the output register shows as issue valid rising, or staying high after a
// handshake. The L2 model's count at the next falling edge already includes every fill done
// the block has seen, so the check allows a same-cycle token return.
task automatic dr5_cap_watch(input int cap);
  bit valid_before = issue_valid;
  bit ready_before = issue_ready;
  while (dr5_watch) begin
    @(negedge clk);
    if (issue_valid && (!valid_before || ready_before)) begin
      dr5_loads++;
      if (l2.held_total >= cap)
        test_fail($sformatf("output register loaded with %0d in flight, cap %0d", l2.held_total,
                            cap));
    end
    if (l2.held_total == 0) dr5_drained = 1;
    if (dr5_drained && l2.held_total > dr5_peak_after_drain)
      dr5_peak_after_drain = l2.held_total;
    if (dr5_drained && l2.held_total > cap)
      test_fail($sformatf("%0d in flight after the drain, cap %0d", l2.held_total, cap));
    valid_before = issue_valid;
    ready_before = issue_ready;
  end
endtask

task automatic test_dr5_cap_drop();
  localparam longint BurstStride = 256;
  logic [PaW-1:0] burst_base[4];
  logic [PcW-1:0] burst_pc[4];
  logic [31:0] value, status_peak;
  logic [31:0] age_outs, queue_full, queue_age_outs, burst_drops, replaced;
  logic [LineW-1:0] loaded_line;
  longint start;
  int held_at_write;
  longint issued_before;
  int issued_lines = 0;
  int unpresented;
  longint loads_at_one;
  longint peak_at_one;
  longint peak_at_six;

  // CAP LOWERED UNDER LOAD
  perf_fresh(1500);
  l2.prefetch_mshrs = 64;
  direct_sweep(64'h0000_0000_8000_A040, 52'h0_0C00_0000, 64, 200, 1, 4);
  start = cycle;
  while (l2.held_total < 40) begin
    @(negedge clk);
    if (cycle - start > 5000) test_fail("the L2 never held 40 prefetches");
  end

  // stall the port until the output register holds a request
  l2.queue_depth = 0;
  start = cycle;
  while (!(issue_valid && !issue_ready)) begin
    @(negedge clk);
    if (cycle - start > 500) test_fail("output register never loaded during the stall");
  end
  loaded_line = issue.line;
  reg_write(RegIssue, issue_value(1, 1, 4));
  held_at_write = l2.held_total;
  if (!(issue_valid && issue.line == loaded_line))
    test_fail("the loaded request changed after the cap write");

  dr5_watch = 1;
  fork
    dr5_cap_watch(1);
  join_none
  l2.queue_depth = 8;

  // wait for the drain, then run new traffic at cap 1
  start = cycle;
  while (!dr5_drained) begin
    @(negedge clk);
    if (cycle - start > 20000) test_fail("in-flight prefetches never drained");
  end
  l2.memory_latency = 60;
  direct_sweep(64'h0000_0000_8000_A144, 52'h0_0D00_0000, 64, 96, 1, 8);
  status_peak = 0;
  while (core.direct.size() > 0) begin
    wait_cycles(37);
    read_status(value);
    if (value[5:0] > status_peak) status_peak = value[5:0];
    if (value[5:0] > 1) test_fail($sformatf("STATUS shows %0d in flight at cap 1", value[5:0]));
  end
  wait_idle();
  dr5_watch = 0;
  wait_cycles(2);
  if (dr5_loads < 4) test_fail($sformatf("only %0d loads at cap 1", dr5_loads));

  // CAP RAISED TO 6 UNDER SLOW MEMORY
  loads_at_one = dr5_loads;
  peak_at_one = dr5_peak_after_drain;
  dr5_loads = 0;
  dr5_drained = 0;
  dr5_peak_after_drain = 0;
  l2.memory_latency = 400;
  reg_write(RegIssue, issue_value(6, 1, 4));
  dr5_watch = 1;
  fork
    dr5_cap_watch(6);
  join_none
  direct_sweep(64'h0000_0000_8000_A1C8, 52'h0_0D80_0000, 64, 160, 1, 6);
  wait_idle();
  dr5_watch = 0;
  wait_cycles(2);
  peak_at_six = dr5_peak_after_drain;
  if (peak_at_six != 6)
    test_fail($sformatf("at cap 6 the in-flight count peaked at %0d", peak_at_six));

  // BURST AGE-OUT WHILE THE PORT IS STALLED
  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~32'h100);
  reg_write(reg_eng_static(0), row(64, 8, 1));
  reg_write(RegAge, age_value(1, 256));
  issued_before = issued_count;
  for (int p = 0; p < 4; p++) begin
    burst_pc[p] = 64'h0000_0000_8000_A248 + 64'(p * 'h104);
    burst_base[p] = 52'h0_0E00_0000 + PaW'(p) * 52'h10_0000;
    direct_access(burst_pc[p], burst_base[p], 1);
    direct_gap(5);
    direct_access(burst_pc[p], burst_base[p] + PaW'(BurstStride), 1);
    direct_gap(5);
  end
  wait_idle();
  if (issued_count != issued_before) test_fail("training accesses issued prefetches");

  // four bursts of eight in two cycles, behind a stalled port
  l2.queue_depth = 0;
  wait_cycles(2);
  for (int p = 0; p < 4; p++)
    direct_access(burst_pc[p], burst_base[p] + PaW'(2 * BurstStride), 1);
  wait_cycles(300);
  l2.queue_depth = 8;
  wait_idle();

  for (int p = 0; p < 4; p++) begin
    bit gap_seen = 0;
    for (int k = 1; k <= 8; k++) begin
      bit issued = perf_line_was_issued(burst_base[p] + PaW'((2 + k) * BurstStride));
      if (issued) issued_lines++;
      if (issued && gap_seen)
        test_fail($sformatf("burst %0d: line %0d issued after an earlier line was not", p, k));
      if (!issued) gap_seen = 1;
    end
  end
  reg_read(cnt_eng(0, CntBurstAgeOut), age_outs);
  reg_read(cnt_eng(0, CntQueueFullDrop), queue_full);
  reg_read(cnt_eng(0, CntBurstDrop), burst_drops);
  reg_read(cnt_eng(0, CntQueueReplace), replaced);
  reg_read(CntQueueAgeOut, queue_age_outs);
  unpresented = 32 - issued_lines - int'(queue_full) - int'(queue_age_outs) - int'(replaced) -
                8 * int'(burst_drops);
  $display("figure: dr5_cap_drop cap 48 to 1 with %0d held and the output register loaded, %0d loads at cap 1, peak %0d in flight after the drain (STATUS peak %0d), peak %0d at cap 6; burst age-outs %0d, %0d of 32 burst lines issued, %0d never presented, queue-full drops %0d, queue age-outs %0d, burst drops %0d",
           held_at_write, loads_at_one, peak_at_one, status_peak, peak_at_six, age_outs,
           issued_lines, unpresented, queue_full, queue_age_outs, burst_drops);

  if (age_outs == 0) test_fail("no burst aged out at the FIFO head");
  if (unpresented < int'(age_outs))
    test_fail($sformatf("%0d burst age-outs but only %0d lines unaccounted", age_outs,
                        unpresented));
endtask
