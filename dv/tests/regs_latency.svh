// A static row rewritten from distance 8 to distance 1 in the middle of a unit-stride sweep, one
// access a cycle. In steady state every access proposes the line 8 ahead. The access presented
// in the write cycle t already sees distance 1 and its run-ahead of 7 lines, so it proposes
// nothing, while the access of cycle t - 1 still proposes its line 8 ahead. The line 8 ahead of
// the access of cycle t is proposed again only 7 accesses later.
task automatic test_regs_latency();
  logic [LineW-1:0] before_line, write_line;
  longint write_cycle;

  regs_wait_sweep();
  l2.memory_latency = 30;
  reg_write(RegCtrl, regs_ctrl(1 << EngStride, 0));
  regs_log_cycles = 1;
  set_exact(1);

  for (int trial = 0; trial < 6; trial++) begin
    logic [PaW-1:0] base = 52'h6_0000_0000 + PaW'(trial) * 52'h20_0000;
    reg_write(reg_eng_static(EngStride), row(8, 8, 1));
    regs_stride_traffic(64'h8000_D000 + 64'(16 * trial), base, 160, 1, 1);
    wait_cycles(80 + rng.range(0, 7));
    reg_write(reg_eng_static(EngStride), row(1, 1, 1));
    write_cycle = cycle;
    wait_idle();

    if (!regs_cycle_lines.exists(write_cycle) || !regs_cycle_lines.exists(write_cycle - 1))
      test_fail($sformatf("trial %0d: no access in cycle %0d or the cycle before", trial,
                          write_cycle));
    before_line = regs_cycle_lines[write_cycle-1][0];
    write_line = regs_cycle_lines[write_cycle][0];
    $display("trial %0d: write in cycle %0d, line %h then %h", trial, write_cycle, before_line,
             write_line);
    if (!regs_issue_cycle.exists(before_line + 8))
      test_fail($sformatf("trial %0d: line %h, 8 ahead of the access before the write, not issued",
                          trial, before_line + 8));
    if (regs_issue_cycle.exists(write_line + 8) &&
        regs_issue_cycle[write_line+8] < write_cycle + 7 + 6)
      test_fail($sformatf("trial %0d: line %h issued in cycle %0d, so the access in the write cycle %0d used the old row",
                          trial, write_line + 8, regs_issue_cycle[write_line+8], write_cycle));
  end
endtask
