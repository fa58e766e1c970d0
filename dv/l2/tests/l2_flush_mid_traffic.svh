// A flush in mid-traffic: requests already taken complete, queued prefetches get fill dones,
// new transfers wait until busy clears, and every line is gone afterwards
task automatic test_l2_flush_mid_traffic();
  logic [31:0] value;
  longint start;
  random_setup(300, 32, 300, 300, 0, 20);
  keep_log = 0;
  for (int round = 0; round < 2; round++) begin
    wait_cycles(rng.range(2000, 4000));
    flush(0);
    start = cycle;
    do reg_read(RegStatus, value); while (value & StatusFlushBusy);
    $display("flush %0d took %0d cycles", round, cycle - start);
    if (cycle - start < Cfg.SetsPerBank * Cfg.Ways)
      test_fail($sformatf("flush busy cleared after %0d cycles, before a walk of every way",
                          cycle - start));
  end
  stop_random();
endtask
