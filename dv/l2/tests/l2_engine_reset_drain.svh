// L2-6: the engine alone is reset with prefetches in flight. Their fill dones are discarded, the
// prefetch port waits for the drain, and demand traffic goes on.
task automatic test_l2_engine_reset_drain();
  logic [31:0] value;
  line_t first = line_at(3, 99, 'h900);
  line_t single = line_at(0, 77, 'h1600);

  // one prefetch misses, the engine is reset, then its fill installs the line marked
  wait_sweep();
  memory.hold_read[single] = 1;
  prefetcher.prefetch(single, FillL2, EngSpatial);
  wait_read_sent(single);
  reset_engine(3);
  reg_read(RegStatus, value);
  if (!(value & StatusDrain)) test_fail($sformatf("STATUS 0x%08h shows no drain", value));
  memory.release_read(single);
  wait_done();
  wait_cycles(30);
  reg_read(RegStatus, value);
  if (value != 0) test_fail($sformatf("STATUS 0x%08h after the drain", value));
  expect_count("fill dones of the prefetch taken before the engine reset",
               count_events(FbFillDone, single), 0);
  reg_read(CntDiscards, value);
  expect_count("discarded fill dones", value, 1);
  upstream[0].read(single);
  wait_done();
  wait_cycles(20);
  expect_count("first uses of the line", count_events(FbFirstUse, single), 1);
  expect_count("prefetch hits observed on the line", count_observations(AccPfHit, single), 1);

  // then in mid-traffic
  random_setup(400, 64, 200, 600, 0, 10);
  memory.read_latency_min = 200;
  memory.read_latency_max = 300;
  keep_log = 0;
  for (int round = 0; round < 3; round++) begin
    longint responses_before;
    wait_cycles(rng.range(800, 1500));
    wait_prefetches_held(1);
    responses_before = upstream[0].response_count + upstream[1].response_count;

    // a prefetch presented in the first cycle after the reset ends. The first reset is longer
    // than a memory read, so that demand responses must come during it.
    @(negedge clk);
    pf_rst_ni = 0;
    prefetcher.random_on = 0;
    prefetcher.clear();
    wait_cycles(round == 0 ? memory.read_latency_max + 100 : rng.range(0, 5));
    if (round == 0 && upstream[0].response_count + upstream[1].response_count == responses_before)
      test_fail("no response during the engine reset");
    prefetcher.prefetch(first + LineW'(round), FillL2, EngCorr);
    engine_release_next = 1;
    @(negedge clk);
    pf_rst_ni = 1;
    engine_release_next = 0;

    // the model checks the drain bit of each STATUS read
    reg_read(RegStatus, value);
    while (prefetcher.valid_next) @(negedge clk);
    prefetcher.random_on = 1;
  end
  stop_random();
  wait_done();
  reg_read(CntDiscards, value);
  if (value == 0) test_fail("no fill done was discarded");
endtask
