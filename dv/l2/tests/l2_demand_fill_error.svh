// L2-5: a fill with an error answers every target with an error, installs nothing and sends a
// fill done only when its MSHR owes one
task automatic test_l2_demand_fill_error();
  line_t demand = line_at(0, 11, 'h700);
  line_t prefetched = line_at(1, 12, 'h700);
  line_t merged = line_at(2, 13, 'h700);
  longint errors;
  memory.read_latency_min = 20;
  memory.read_latency_max = 20;
  wait_sweep();

  // demand fill with an error and merged reads: no fill done
  memory.error_line[demand] = 1;
  memory.hold_read[demand] = 1;
  for (int index = 0; index < Cfg.Targets; index++) upstream[index % 2].read(demand, index);
  wait_read_sent(demand);
  wait_cycles(20);
  memory.release_read(demand);
  wait_done();
  errors = upstream[0].error_count + upstream[1].error_count;
  expect_count("error responses of the demand fill", errors, Cfg.Targets);
  expect_count("fill dones of the demand line", count_events(FbFillDone, demand), 0);
  upstream[0].read(demand);
  wait_done();
  expect_count("memory reads of the demand line", reads_of(demand), 2);

  // prefetch fill with an error: fill done without victim, nothing installed
  memory.error_line[prefetched] = 1;
  prefetcher.prefetch(prefetched, FillL2, EngCorr);
  wait_done();
  wait_cycles(20);
  expect_count("fill dones of the prefetched line", count_events(FbFillDone, prefetched), 1);
  foreach (events[i])
    if (events[i].line == prefetched && events[i].victim_valid)
      test_fail("fill done with a victim for a fill with an error");
  upstream[1].read(prefetched);
  wait_done();
  expect_count("memory reads of the prefetched line", reads_of(prefetched), 2);

  // late-merged prefetch with an error: the read gets the error and the fill done is sent
  memory.error_line[merged] = 1;
  memory.hold_read[merged] = 1;
  prefetcher.prefetch(merged, FillL2, EngStride);
  wait_read_sent(merged);
  upstream[0].read(merged);
  wait_cycles(20);
  memory.release_read(merged);
  wait_done();
  wait_cycles(20);
  expect_count("error responses", upstream[0].error_count + upstream[1].error_count, errors + 1);
  expect_count("late merges of the merged line", count_events(FbLateMerge, merged), 1);
  expect_count("fill dones of the merged line", count_events(FbFillDone, merged), 1);
endtask
