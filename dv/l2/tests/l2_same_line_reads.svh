// L2-1: reads of one line from both ports in one cycle and in consecutive slots, and several
// from one port, make one memory read and are all answered
task automatic test_l2_same_line_reads();
  int count;
  memory.read_latency_min = 60;
  memory.read_latency_max = 90;
  wait_sweep();

  for (int bank = 0; bank < Cfg.Banks; bank++) begin
    for (int spacing = 0; spacing <= 6; spacing++) begin
      line_t line = line_at(bank, 3 + spacing, 'h200 + bank);
      upstream[0].read(line, 0);
      upstream[1].gap(spacing);
      upstream[1].read(line, 32);
      wait_done();
      expect_count($sformatf("memory reads of line %h, ports %0d cycles apart", line, spacing),
                   reads_of(line), 1);
    end

    // one port back to back, then both ports past the target count
    for (int reads = 2; reads <= 2 * Cfg.Targets + 2; reads++) begin
      line_t line = line_at(bank, 20 + reads, 'h300 + bank);
      for (int index = 0; index < reads; index++) upstream[reads % 2 ? index % 2 : 0].read(line);
      wait_done();
      expect_count($sformatf("memory reads of line %h after %0d reads", line, reads),
                   reads_of(line), 1);
    end
  end
endtask
