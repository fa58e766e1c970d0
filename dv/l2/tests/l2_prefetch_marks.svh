// A prefetched line of a set whose other ways hold demand lines, with the prefetched one made
// the victim
task automatic prefetched_victim(input int unsigned bank, input int unsigned set, output line_t line);
  line = set_line(bank, set, 0);
  prefetcher.prefetch(line, FillL2, EngSpatial);
  wait_done();
  wait_cycles(20);
  fill_set(bank, set, Cfg.Ways, 1, 1);
  make_victim(bank, set, 0);
endtask

// L2-12: a write-back miss installs over a prefetched line that was never used, which reports
// evicted unused, and the new line is not marked
task automatic test_l2_wb_miss_evicts_prefetch();
  line_t line;
  line_t written = set_line(0, 500, Cfg.Ways + 1);
  longint since;
  wait_sweep();
  prefetched_victim(0, 500, line);
  since = cycle;
  upstream[0].write_back(written, rng.data());
  wait_done();
  wait_cycles(20);
  expect_count("evicted unused of the prefetched line", count_events(FbEvictUnused, line, since), 1);
  upstream[1].read(written);
  wait_done();
  wait_cycles(20);
  expect_count("hits on the installed line", count_observations(AccHit, written, since), 1);
  expect_count("first uses of the installed line", count_events(FbFirstUse, written, since), 0);
  expect_count("memory reads of the installed line", reads_of(written), 0);
endtask

// L2-13: a write-back hit on a prefetched line reports nothing and keeps the mark, so its later
// eviction reports evicted unused, and its dirty data is written back
task automatic test_l2_wb_hit_prefetched();
  line_t line;
  line_t other = set_line(1 % Cfg.Banks, 501, Cfg.Ways + 1);
  line_data_t value = rng.data();
  longint since;
  wait_sweep();
  line = set_line(1 % Cfg.Banks, 501, 0);
  prefetcher.prefetch(line, FillL2, EngCorr);
  wait_done();
  wait_cycles(20);
  since = cycle;
  upstream[0].write_back(line, value);
  wait_done();
  wait_cycles(20);
  foreach (events[i])
    if (events[i].cycle >= since && events[i].line == line)
      test_fail($sformatf("event %s after a write-back hit", events[i].kind.name()));
  fill_set(1 % Cfg.Banks, 501, Cfg.Ways, 1, 1);
  make_victim(1 % Cfg.Banks, 501, 0);
  upstream[1].read(other);
  wait_done();
  wait_cycles(20);
  expect_count("evicted unused of the written line", count_events(FbEvictUnused, line, since), 1);
  expect_count("first uses of the written line", count_events(FbFirstUse, line, since), 0);
  expect_count("memory writes of the written line", writes_of(line), 1);
  if (memory.value_of(line) != value) test_fail("the written line reached memory with other data");
endtask
