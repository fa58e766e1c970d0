// L2-6: the L2 is reset in mid-traffic with the L1 side, the memory side and the engine, twice,
// and every port takes transfers again after the sweep
task automatic test_l2_reset_mid_traffic();
  random_setup(400, 32, 250, 400, 10, 20);
  memory.read_latency_min = 100;
  memory.read_latency_max = 300;
  keep_log = 0;
  for (int round = 0; round < 2; round++) begin
    longint taken_before[NumPorts];
    longint prefetches_before;
    wait_cycles(rng.range(1500, 3000));
    wait_prefetches_held(1);
    reset_l2(rng.range(1, 6));
    prefetch_ready_seen = 0;
    taken_before = req_taken_of;
    prefetches_before = prefetcher.taken_count;
    wait_sweep();
    wait_cycles(1000);
    for (int port = 0; port < NumPorts; port++)
      if (req_taken_of[port] == taken_before[port])
        test_fail($sformatf("port %0d took no request after the reset", port));
    if (!prefetch_ready_seen) test_fail("prefetch ready stayed low after the reset");
    if (prefetcher.taken_count == prefetches_before) test_fail("no prefetch taken after the reset");
  end
  stop_random();
endtask
