// L2-3: a read of a line whose fill issues in each cycle around the read's compare, on an
// otherwise idle bank, for a prefetch MSHR and a demand MSHR. Every read is answered.
task automatic test_l2_read_meets_fill();
  longint since;
  memory.read_latency_min = 5;
  memory.read_latency_max = 5;
  wait_sweep();

  for (int demand = 0; demand < 2; demand++) begin
    for (int delta = -6; delta <= 10; delta++) begin
      line_t line = line_at((delta + 6) % Cfg.Banks, 40 + delta, 'h400 + 32 * demand + delta + 6);
      since = cycle;
      memory.hold_read[line] = 1;
      if (demand) upstream[1].read(line);
      else prefetcher.prefetch(line, FillL2, EngSpatial);
      wait_read_sent(line);
      wait_cycles(20);
      if (delta < 0) begin
        upstream[0].read(line);
        wait_cycles(-delta);
        memory.release_read(line);
      end else begin
        memory.release_read(line);
        wait_cycles(delta);
        upstream[0].read(line);
      end
      wait_done();
      wait_cycles(20);
      expect_count($sformatf("memory reads of line %h, read %0d cycles after the release", line,
                             delta), reads_of(line), 1);
      if (!demand)
        expect_count($sformatf("late merges and first uses of line %h", line),
                     count_events(FbLateMerge, line, since) + count_events(FbFirstUse, line, since),
                     1);
    end
  end
endtask
