// The message model's counterexample sequences, one test each

// A write-back miss waits as an install when a flush starts, for a range of cycles between the
// transfer and the flush command
task automatic test_l2_flush_waiting_install();
  logic [31:0] value;
  wait_sweep();
  for (int delta = 0; delta <= 8; delta++) begin
    line_t line = line_at(delta, 20 + delta, 'h1100);
    line_data_t written = rng.data();
    int reads_before;
    upstream[delta % 2].write_back(line, written);
    wait_cycles(delta);
    flush();
    wait_done();
    if (memory.value_of(line) != written)
      test_fail($sformatf("flush %0d cycles after the write-back left line %h stale in memory",
                          delta, line));
    reads_before = reads_of(line);
    upstream[1 - delta % 2].read(line);
    wait_done();
    expect_count($sformatf("memory reads of line %h after the flush", line),
                 reads_of(line) - reads_before, 1);
    expect_data(1 - delta % 2, line, written, "read after the flush");
  end
endtask

// The flush walks out a dirty line whose write ack memory holds, and busy stays set until the ack
task automatic test_l2_flush_waits_for_acks();
  logic [31:0] value;
  line_t line = line_at(1, 33, 'h1200);
  line_data_t written = rng.data();
  wait_sweep();
  upstream[0].write_back(line, written);
  wait_done();
  memory.hold_ack[line] = 1;
  flush(0);
  while (writes_of(line) == 0) @(negedge clk);
  for (int poll = 0; poll < 20; poll++) begin
    reg_read(RegStatus, value);
    if (!(value & StatusFlushBusy)) test_fail("flush busy cleared with a write ack outstanding");
    wait_cycles(10);
  end
  memory.release_ack(line);
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  if (memory.value_of(line) != written) test_fail("memory does not hold the flushed line");
endtask

// Dirty lines of one set, one more than the data slots, walked out while the write request
// channel is held. The walk waits for a slot and no data is lost.
task automatic test_l2_walk_one_data_slot();
  logic [31:0] value;
  line_t lines[$];
  line_data_t values[$];
  longint start;
  wait_sweep();
  for (int index = 0; index <= Cfg.WbDataSlots; index++) begin
    lines.push_back(set_line(0, 9, index));
    values.push_back(rng.data());
    upstream[index % 2].write_back(lines[index], values[index]);
  end
  wait_done();
  memory.write_req_throttle.force_low = 1;
  flush(0);
  start = cycle;
  wait_cycles(Cfg.SetsPerBank * Cfg.Ways + 200);
  reg_read(RegStatus, value);
  if (!(value & StatusFlushBusy)) test_fail("flush ended with the write channel held");
  memory.write_req_throttle.force_low = 0;
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  foreach (lines[i])
    if (memory.value_of(lines[i]) != values[i])
      test_fail($sformatf("line %h reached memory with other data", lines[i]));
endtask

// Port 1 misses on X, and port 0 writes X back before the read data comes. The write-back
// retries until the fill has installed X, then hits. The read returns the old line.
task automatic test_l2_writeback_meets_mshr();
  wait_sweep();
  for (int round = 0; round < 8; round++) begin
    line_t line = line_at(round, 40 + round, 'h1300);
    line_data_t written = rng.data();
    memory.hold_read[line] = 1;
    upstream[1].read(line);
    wait_read_sent(line);
    upstream[0].gap(round);
    upstream[0].write_back(line, written);
    wait_cycles(round * 4);
    memory.release_read(line);
    wait_done();
    expect_data(1, line, initial_line(line), "read that missed before the write-back");
    upstream[1].read(line);
    wait_done();
    expect_count($sformatf("memory reads of line %h", line), reads_of(line), 1);
    expect_data(1, line, written, "read after the write-back");
  end
endtask

// More write-backs of one set than it has ways, so that dirty X is evicted, then a read of X
// while memory holds X's write ack
task automatic test_l2_read_meets_wb_entry();
  line_t line = set_line(2 % Cfg.Banks, 44, 0);
  line_data_t written = rng.data();
  wait_sweep();
  memory.hold_ack[line] = 1;
  upstream[0].write_back(line, written);
  wait_responses();
  for (int index = 1; index <= Cfg.Ways; index++) begin
    upstream[index % 2].write_back(set_line(2 % Cfg.Banks, 44, index), rng.data());
    wait_responses();
  end
  if (writes_of(line) != 1) test_fail($sformatf("line %h was not evicted", line));
  upstream[1].read(line);
  wait_cycles(200);
  expect_count("memory reads of the line before its write ack", reads_of(line), 0);
  memory.release_ack(line);
  wait_done();
  expect_count("memory reads of the line after its write ack", reads_of(line), 1);
  expect_data(1, line, written, "read after the write ack");
endtask

// Port 1 misses on X, port 0's write-back of X retries on the MSHR, then the read data comes
task automatic test_l2_retry_wakes_on_fill();
  wait_sweep();
  for (int round = 0; round < 8; round++) begin
    line_t line = line_at(round, 50 + round, 'h1400);
    line_data_t written = rng.data();
    memory.hold_read[line] = 1;
    upstream[1].read(line);
    wait_read_sent(line);
    upstream[0].write_back(line, written);
    wait_cycles(30);
    memory.release_read(line);
    wait_done();
    upstream[round % 2].read(line);
    wait_done();
    expect_count($sformatf("memory reads of line %h", line), reads_of(line), 1);
    expect_data(round % 2, line, written, "read after the write-back");
  end
endtask

// An L2 prefetch whose read data has an error: one fill done without victim, nothing installed,
// and no use event later
task automatic test_l2_prefetch_error_fill();
  wait_sweep();
  for (int round = 0; round < 4; round++) begin
    line_t line = line_at(round, 60 + round, 'h1500);
    longint since = cycle;
    memory.error_line[line] = 1;
    prefetcher.prefetch(line, FillL2, engine_e'(round));
    wait_done();
    wait_cycles(20);
    expect_count($sformatf("fill dones of line %h", line), count_events(FbFillDone, line, since), 1);
    foreach (events[i])
      if (events[i].cycle >= since && events[i].line == line && events[i].victim_valid)
        test_fail("fill done with a victim after a fill with an error");
    upstream[round % 2].read(line);
    wait_done();
    wait_cycles(20);
    expect_count($sformatf("memory reads of line %h", line), reads_of(line), 2);
    expect_count($sformatf("first uses of line %h", line), count_events(FbFirstUse, line, since), 0);
    expect_count($sformatf("misses observed on line %h", line),
                 count_observations(AccMiss, line, since), 1);
  end
endtask

// The pipeline model's cases

// A write-back of X is taken just after the fill of X's prefetch MSHR issues, for a range of
// cycles after the read data. It retries on the filling MSHR and hits after the fill.
task automatic test_l2_wb_meets_fill();
  wait_sweep();
  for (int delta = 0; delta <= 10; delta++) begin
    line_t line = line_at(delta, 70 + delta, 'h1700 + delta);
    line_data_t written = rng.data();
    longint start;
    memory.read_latency_min = 1;
    memory.read_latency_max = 1;
    memory.hold_read[line] = 1;
    prefetcher.prefetch(line, FillL2, EngStream);
    wait_read_sent(line);
    wait_cycles(5);
    memory.release_read(line);
    start = cycle;
    while (memory.read_waiting(line)) begin
      @(negedge clk);
      if (cycle - start > 1000) test_fail($sformatf("read data of line %h not taken", line));
    end
    upstream[delta % 2].gap(delta);
    upstream[delta % 2].write_back(line, written);
    wait_done();
    upstream[1 - delta % 2].read(line);
    wait_done();
    expect_count($sformatf("memory reads of line %h", line), reads_of(line), 1);
    expect_data(1 - delta % 2, line, written, "read after the write-back");
  end
endtask

// Write-back misses of X0 and X2 from both ports wait as installs while the fill of a prefetch of
// X1 in the same empty set arrives, over a range of cycles. With two ways X2 evicts X0, whose
// data must be written back whole.
task automatic test_l2_install_spacing();
  wait_sweep();
  for (int delta = -2; delta <= 8; delta++) begin
    int unsigned bank = (delta + 2) % Cfg.Banks;
    int unsigned set = 80 + delta;
    line_t lines[3];
    line_data_t values[3];
    for (int index = 0; index < 3; index++) lines[index] = set_line(bank, set, index);
    values[0] = rng.data();
    values[1] = initial_line(lines[1]);
    values[2] = rng.data();
    memory.hold_read[lines[1]] = 1;
    prefetcher.prefetch(lines[1], FillL2, EngCorr);
    wait_read_sent(lines[1]);
    if (delta < 0) begin
      memory.release_read(lines[1]);
      wait_cycles(-delta);
    end
    upstream[0].write_back(lines[0], values[0]);
    upstream[1].write_back(lines[2], values[2]);
    if (delta >= 0) begin
      wait_cycles(delta);
      memory.release_read(lines[1]);
    end
    wait_done();
    for (int index = 0; index < 3; index++) upstream[index % 2].read(lines[index]);
    wait_done();
    for (int index = 0; index < 3; index++)
      expect_data(index % 2, lines[index], values[index], $sformatf("read of line %0d", index));
  end
endtask
