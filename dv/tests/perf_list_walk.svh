// Second-pass coverage of a list walked twice: prefetch hits of the enabled run over the
// primary misses of the disabled run.
function automatic real list_walk_coverage(input eng_perf_t enabled, input eng_perf_t baseline);
  return perf_ratio(enabled.pass_hits, baseline.pass_primary);
endfunction

function automatic string list_walk_text(input int nodes, input eng_perf_t enabled,
                                         input eng_perf_t baseline);
  return $sformatf(
      "%0d nodes: second pass coverage %0.3f (%0d prefetch hits, %0d of them late, over %0d baseline misses), timeliness %0.3f; whole run coverage %0.3f, accuracy %0.3f, timeliness %0.3f (%0d issued)",
      nodes,
      list_walk_coverage(
          enabled, baseline
      ),
      enabled.pass_hits,
      enabled.pass_late,
      baseline.pass_primary,
      perf_ratio(
          enabled.pass_hits - enabled.pass_late, enabled.pass_hits
      ),
      perf_coverage(
          enabled.run, baseline.run
      ),
      perf_accuracy(
          enabled.run
      ),
      perf_timely(
          enabled.run
      ),
      enabled.run.issued
  );
endfunction

// The list walked twice in one order, one access every fourth cycle, with the second-pass
// figures taken by the monitor of the performance runs. A list that fits in the L2 sets
// empty_l2, and the L2 is emptied between the passes, so that its second pass misses.
task automatic corr_list_run(input string name, input logic [LineW-1:0] order[$], input bit enabled,
                             output eng_perf_t result, input bit empty_l2 = 0);
  localparam logic [PcW-1:0] WalkPc = 64'h0000_0000_800D_0040;
  perf_fresh(60);
  eng_pass_length = order.size();
  eng_pass_seen = 0;
  eng_pass_primary = 0;
  eng_pass_hits = 0;
  eng_pass_late = 0;
  eng_pass_mshr.delete();
  if (!enabled) reg_write(RegCtrl, CtrlReset & ~32'h1);
  eng_sweep_done();
  set_exact(enabled);
  for (int pass = 0; pass < 2; pass++) begin
    if (pass > 0 && empty_l2) begin
      wait_traffic_done();
      wait_idle();
      l2.evict_all();
      wait_idle();
    end
    foreach (order[i]) begin
      direct_access(WalkPc, {order[i], 6'h0}, 1);
      direct_gap(3);
    end
  end
  wait_traffic_done();
  wait_idle();
  if (enabled) check_exact_clean();
  set_exact(0);

  result.run.accesses = perf_accesses;
  result.run.primary_misses = perf_primary_misses;
  result.run.misses = l2.demand_misses;
  result.run.first_uses = l2.first_uses;
  result.run.late_merges = l2.late_merges;
  result.run.issued = l2.prefetches_accepted;
  result.pass_primary = eng_pass_primary;
  result.pass_hits = eng_pass_hits;
  result.pass_late = eng_pass_late;
  $display(
      "run %s %s: %0d accesses, %0d primary misses, %0d issued; second pass %0d primary misses, %0d prefetch hits (%0d late)",
      name, enabled ? "enabled" : "disabled", result.run.accesses, result.run.primary_misses,
      result.run.issued, result.pass_primary, result.pass_hits, result.pass_late);
  if (enabled) $display("run %s engines:%s", name, eng_engine_text());
  eng_pass_length = 0;
endtask

task automatic test_perf_list_walk();
  localparam int Nodes = 2048;
  localparam real Target = 0.50;
  eng_perf_t enabled, baseline;
  logic [LineW-1:0] nodes[$];

  watchdog_cycles = 2_000_000;
  eng_record = 0;

  // Nodes 128 KiB apart on 2 MiB pages fill 64 sets of the L2 with 32 lines each, so the
  // second pass misses in every set without prefetching.
  eng_perf_trace("list_walk_2048", 1, 1, Nodes, enabled);
  foreach (perf_line_seen[line]) nodes.push_back(line);
  eng_perf_trace("list_walk_2048", 1, 0, Nodes, baseline);

  $display("figure: perf_list_walk %s, on %s", list_walk_text(Nodes, enabled, baseline),
           corr_entries_text(nodes));

  if (baseline.pass_primary < Nodes * 9 / 10)
    test_fail($sformatf(
              "the baseline second pass missed %0d times for %0d nodes", baseline.pass_primary, Nodes
              ));
  if (list_walk_coverage(enabled, baseline) < Target)
    test_fail($sformatf(
              "second pass coverage %0.3f of the %0d-node list, below %0.2f",
              list_walk_coverage(
                  enabled, baseline
              ),
              Nodes,
              Target
              ));
endtask
