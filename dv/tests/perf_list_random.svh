// A 2,048-node list at random lines of a 64 MiB pool. The nodes lie on 64 random L2 sets, 32 in
// each, so the second pass misses without prefetching, and line bits 19:11 are random, so the
// nodes fill the successor entries as random keys do.
task automatic corr_random_nodes(input logic [LineW-1:0] pool_first, input int count,
                                 output logic [LineW-1:0] nodes[$]);
  localparam int L2Sets = 64;
  int l2_set[$];
  bit taken[logic [LineW-1:0]];
  bit set_taken[int];
  while (l2_set.size() < L2Sets) begin
    int set = rng.range(0, 2047);
    if (set_taken.exists(set)) continue;
    set_taken[set] = 1;
    l2_set.push_back(set);
  end
  nodes.delete();
  while (nodes.size() < count) begin
    logic [LineW-1:0] line = pool_first + (LineW'(rng.range(
        0, 511
    )) << 11) + LineW'(l2_set[nodes.size()%L2Sets]);
    if (taken.exists(line)) continue;
    taken[line] = 1;
    nodes.push_back(line);
  end
  for (int i = nodes.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    logic [LineW-1:0] swap = nodes[i];
    nodes[i] = nodes[j];
    nodes[j] = swap;
  end
endtask

task automatic test_perf_list_random();
  localparam int Nodes = 2048;
  localparam real Target = 0.50;
  logic [LineW-1:0] order[$];
  eng_perf_t enabled, baseline;
  real coverage;

  watchdog_cycles = 2_000_000;
  eng_record = 0;
  corr_random_nodes(line_of(52'h2_0000_0000), Nodes, order);
  corr_list_run("random pool", order, 0, baseline);
  corr_list_run("random pool", order, 1, enabled);
  coverage = list_walk_coverage(enabled, baseline);
  $display(
      "figure: perf_list_random %0d nodes in 64 MiB on %s: second pass coverage %0.3f (%0d prefetch hits, %0d of them late, over %0d baseline misses), target %0.2f",
      Nodes, corr_entries_text(order), coverage, enabled.pass_hits, enabled.pass_late,
      baseline.pass_primary, Target);

  if (baseline.pass_primary < Nodes * 9 / 10)
    test_fail(
        $sformatf(
        "the baseline second pass missed %0d times for %0d nodes", baseline.pass_primary, Nodes));
  if (coverage < Target)
    test_fail($sformatf(
              "second pass coverage %0.3f of the random list, below %0.2f", coverage, Target));
endtask
