// L2-2: a write-back hit on the victim of its set, then a fill or an install in the same set
// over a range of slots around it. The dirty data must survive, in the L2 or in memory.
task automatic test_l2_wb_hit_then_fill();
  line_t written[$];
  line_data_t values[$];
  longint taken;
  int iteration = 0;
  memory.read_latency_min = 30;
  memory.read_latency_max = 30;
  wait_sweep();

  for (int install = 0; install < 2; install++) begin
    for (int delta = -3; delta <= 8; delta++) begin
      int unsigned bank = iteration % Cfg.Banks;
      int unsigned set = 1 + iteration % (Cfg.SetsPerBank - 1);
      int way = iteration % Cfg.Ways;
      line_t victim = set_line(bank, set, way);
      line_t other = set_line(bank, set, Cfg.Ways);
      line_data_t value = rng.data();
      iteration++;

      fill_set(bank, set, Cfg.Ways);
      make_victim(bank, set, way);

      // fill: its read data is released delta cycles after the write-back is taken
      if (!install) begin
        memory.hold_read[other] = 1;
        upstream[1].read(other);
        wait_read_sent(other);
        if (delta < 0) begin
          memory.release_read(other);
          wait_cycles(-delta);
        end
      end
      upstream[0].write_back(victim, value);
      wait_taken(0, cycle - 1, taken);
      if (install) begin
        // an install issues from the retry queue a few slots after the miss
        wait_cycles(delta + 3);
        upstream[1].write_back(other, rng.data());
      end else if (delta >= 0) begin
        while (cycle < taken + delta) @(negedge clk);
        memory.release_read(other);
      end
      wait_done();
      written.push_back(victim);
      values.push_back(value);
    end
  end

  // every written line reads back its value, checked by the model, and is written back intact
  foreach (written[i]) upstream[i % 2].read(written[i]);
  wait_done();
  flush();
  foreach (written[i])
    if (memory.value_of(written[i]) != values[i])
      test_fail($sformatf("line %h lost its write-back data", written[i]));
endtask
