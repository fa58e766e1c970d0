// A list larger than the L2, walked twice. Its second pass has no target, and the figure gives
// the bound 4096 / nodes that the successor table sets.
task automatic test_perf_list_large();
  localparam int Nodes = 40000;
  eng_perf_t enabled, baseline;
  real bound = 4096.0 / real'(Nodes);

  watchdog_cycles = 30_000_000;
  eng_record = 0;
  eng_perf_trace($sformatf("list_walk_%0d", Nodes), 1, 1, Nodes, enabled);

  // The disabled run takes a 4-cycle memory. Without prefetches every load of the walk waits
  // for the one before it, so the L2 sees the same accesses in the same order at any latency,
  // and the run takes a tenth of the cycles.
  eng_perf_trace($sformatf("list_walk_%0d", Nodes), 1, 0, Nodes, baseline, 4);

  $display("figure: perf_list_large %s, bound 4096 / nodes %0.3f",
           list_walk_text(Nodes, enabled, baseline), bound);

  if (baseline.pass_primary < Nodes * 9 / 10)
    test_fail($sformatf(
              "the baseline second pass missed %0d times for %0d nodes", baseline.pass_primary, Nodes
              ));
endtask
