// Lists of 2,048 equal nodes packed one after another from one base, walked twice in one
// shuffled order. A node size of s bytes puts successive nodes s / 64 lines apart, so the
// nodes lie in consecutive L2 sets and the whole list fits in the L2. The L2 is therefore
// emptied between the passes, as traffic of other cores would empty it, and the second pass
// misses without prefetching.
task automatic test_perf_list_packed();
  localparam int Nodes = 2048;
  localparam real Target = 0.50;
  localparam logic [PaW-1:0] Base = 52'h0_9000_0000;
  // 272 and 1,088 bytes, then 2,016 and 4,032 bytes, the two sizes that a multiplicative index
  // alone served worst, and 4,048 bytes, the worst size of the skewed table
  int sizes[5] = '{272, 1088, 2016, 4032, 4048};
  string failures = "";

  watchdog_cycles = 2_000_000;
  eng_record = 0;
  foreach (sizes[s]) begin
    logic [LineW-1:0] nodes[$];
    eng_perf_t enabled, baseline;
    real coverage;
    string name = $sformatf("%0d-byte nodes", sizes[s]);

    for (int k = 0; k < Nodes; k++) nodes.push_back(line_of(Base + PaW'(k) * PaW'(sizes[s])));
    for (int i = nodes.size() - 1; i > 0; i--) begin
      int j = rng.range(0, i);
      logic [LineW-1:0] swap = nodes[i];
      nodes[i] = nodes[j];
      nodes[j] = swap;
    end

    corr_list_run(name, nodes, 0, baseline, 1);
    corr_list_run(name, nodes, 1, enabled, 1);
    coverage = list_walk_coverage(enabled, baseline);
    $display(
        "figure: perf_list_packed %0d nodes of %0d bytes on %s: second pass coverage %0.3f (%0d prefetch hits, %0d of them late, over %0d baseline misses), target %0.2f",
        Nodes, sizes[s], corr_entries_text(nodes), coverage, enabled.pass_hits,
        enabled.pass_late, baseline.pass_primary, Target);

    if (baseline.pass_primary < Nodes * 9 / 10)
      failures = {failures, $sformatf(
                  "; the baseline second pass of %s missed %0d times", name, baseline.pass_primary)};
    if (coverage < Target)
      failures = {failures, $sformatf("; second pass coverage %0.3f of %s", coverage, name)};
  end
  if (failures != "") test_fail(failures.substr(2, failures.len() - 1));
endtask
