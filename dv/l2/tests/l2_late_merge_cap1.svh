// L2-5: with one prefetch allowed in flight, as an engine at a cap of 1, every prefetch that a
// read late-merges into must still send its fill done, or the next one never goes
task automatic test_l2_late_merge_cap1();
  longint start;
  prefetcher.cap = 1;
  memory.read_latency_min = 10;
  memory.read_latency_max = 40;
  wait_sweep();

  for (int index = 0; index < 24; index++) begin
    line_t line = line_at(index, 60 + index, 'h600 + index);
    longint since = cycle;
    memory.hold_read[line] = 1;
    prefetcher.prefetch(line, FillL2, engine_e'(index % 4));
    wait_read_sent(line);
    upstream[index % 2].read(line, index);
    wait_cycles(12);
    memory.release_read(line);
    start = cycle;
    while (count_events(FbFillDone, line, since) == 0) begin
      @(negedge clk);
      if (cycle - start > 2000) test_fail($sformatf("no fill done for line %h", line));
    end
    wait_done();
    expect_count($sformatf("late merges of line %h", line), count_events(FbLateMerge, line, since),
                 1);

    // the fill installed the line unmarked, so a read hits without first use
    upstream[1 - index % 2].read(line);
    wait_done();
    expect_count($sformatf("first uses of line %h", line), count_events(FbFirstUse, line, since),
                 0);
    expect_count($sformatf("fill dones of line %h", line), count_events(FbFillDone, line, since),
                 1);
  end
endtask
