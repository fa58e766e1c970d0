// A static row rewritten from distance 8 to distance 1 in the middle of a unit-stride sweep
// that presents accesses in pairs of consecutive cycles. In steady state every access proposes
// the line 8 ahead and leaves a run-ahead of 8. The access presented in the write cycle t sees
// distance 1 with a run-ahead of 7 and proposes nothing, while the access of cycle t - 1 still
// proposes its line 8 ahead, issued about 6 cycles later. With distance 1 the line 8 ahead of
// the access of cycle t comes up again only after the run-ahead has drained, 7 accesses later.
localparam int RegsLatencyBound = 12;  // cycles from the access to the issue of its line

task automatic test_regs_latency();
  logic [LineW-1:0] earlier_line, write_line;
  longint write_cycle;
  int aligned = 0;

  l2.memory_latency = 30;
  reg_write(RegCtrl, regs_ctrl(1 << EngStride, 0));
  regs_log_cycles = 1;
  set_exact(1);

  for (int trial = 0; trial < 32 && aligned < 4; trial++) begin
    logic [PaW-1:0] base = 52'h6_0000_0000 + PaW'(trial) * 52'h20_0000;
    reg_write(reg_eng_static(EngStride), row(8, 8, 1));
    for (int i = 0; i < 80; i++) begin
      direct_access(64'h8000_D000 + 64'(16 * trial), base + PaW'(128 * i), 1);
      direct_gap(0);
      direct_access(64'h8000_D000 + 64'(16 * trial), base + PaW'(128 * i + 64), 1);
      // the first trigger's burst of 8 drains before the single-line bursts queue behind it
      direct_gap(i == 1 ? 12 : 2);
    end
    wait_cycles(120 + rng.range(0, 3));
    reg_write(reg_eng_static(EngStride), row(1, 1, 1));
    write_cycle = cycle;
    wait_idle();

    // only a write whose cycle and the cycle before both carry an access decides
    if (!regs_cycle_lines.exists(write_cycle) || !regs_cycle_lines.exists(write_cycle - 1))
      continue;
    aligned++;
    earlier_line = regs_cycle_lines[write_cycle-1][0];
    write_line = regs_cycle_lines[write_cycle][0];
    $display("trial %0d: write in cycle %0d between lines %h and %h", trial, write_cycle,
             earlier_line, write_line);
    if (!regs_issue_cycle.exists(earlier_line + 8) ||
        regs_issue_cycle[earlier_line+8] > write_cycle - 1 + RegsLatencyBound)
      test_fail($sformatf("trial %0d: line %h, 8 ahead of the access before the write cycle %0d, not issued by cycle %0d, so that access used the new row",
                          trial, earlier_line + 8, write_cycle, write_cycle - 1 + RegsLatencyBound));
    if (regs_issue_cycle.exists(write_line + 8) &&
        regs_issue_cycle[write_line+8] <= write_cycle + RegsLatencyBound)
      test_fail($sformatf("trial %0d: line %h issued in cycle %0d, so the access in the write cycle %0d used the old row",
                          trial, write_line + 8, regs_issue_cycle[write_line+8], write_cycle));
  end
  if (aligned < 4) test_fail($sformatf("only %0d writes landed between two accesses", aligned));
endtask
