// L2-4: a dirty line sits in a write-back entry whose ack is held, a port's write-back of it
// waits in the retry queue and prefetches are queued when the flush starts. After busy clears
// no line is valid or dirty, and memory holds the port's data.
task automatic test_l2_flush_waiting_wb();
  int unsigned bank = 2 % Cfg.Banks;
  int unsigned set = 7;
  line_t line = set_line(bank, set, 0);
  line_data_t first = rng.data();
  line_data_t second = rng.data();
  line_t cached[$];
  logic [31:0] value;
  int reads_before;
  wait_sweep();

  // the line is installed dirty, then evicted with its ack held
  memory.hold_ack[line] = 1;
  upstream[0].write_back(line, first);
  wait_responses();
  fill_set(bank, set, Cfg.Ways, 1, 1);
  make_victim(bank, set, 0, 1);
  upstream[1].read(set_line(bank, set, Cfg.Ways));
  wait_responses();
  for (int index = 1; index <= Cfg.Ways; index++) cached.push_back(set_line(bank, set, index));
  if (writes_of(line) != 1) test_fail($sformatf("line %h was not written back", line));

  // the port's write-back waits on the entry, and prefetches wait in their queues
  upstream[0].write_back(line, second);
  for (int index = 0; index < 4 * Cfg.PrefetchEntries; index++)
    prefetcher.prefetch(line_at(index, 30 + index, 'h500), FillL2, EngStream);
  wait_cycles(8);
  flush(0);
  wait_cycles(100);
  memory.release_ack(line);
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  wait_done();
  if (memory.value_of(line) != second)
    test_fail($sformatf("memory holds other data than the last write-back of line %h", line));

  // nothing is left valid: every read goes to memory and the line reads the second value
  reads_before = reads_of(line);
  upstream[1].read(line);
  foreach (cached[i]) upstream[i % 2].read(cached[i]);
  wait_done();
  expect_count("memory reads of the written line after the flush", reads_of(line) - reads_before,
               1);
  foreach (cached[i])
    expect_count($sformatf("memory reads of line %h", cached[i]), reads_of(cached[i]), 2);
endtask
