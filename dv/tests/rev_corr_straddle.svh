// Nodes of a list whose pool straddles 8 MiB. The pool of 2,048 lines is copied 32 times, 16
// MiB apart, and each copy holds 64 nodes on 64 L2 sets, so the 2,048 nodes put 32 lines in
// each set and the second pass misses without prefetching. The 32 nodes of the lower half of a
// copy lie one per 2 KiB region, and the 32 of the upper half sit where the lower ones alias
// in the correlation table when the pool straddles 8 MiB.
function automatic void rev_straddle_nodes(input logic [LineW-1:0] pool_first,
                                           output logic [LineW-1:0] nodes[$]);
  localparam int Copies = 32;
  localparam int HalfLines = 1024;
  localparam logic [LineW-1:0] CopyPitch = 46'h4_0000;  // 16 MiB
  logic [11:0] alias_offset = corr_index(pool_first) ^ corr_index(pool_first + HalfLines);
  nodes.delete();
  for (int copy = 0; copy < Copies; copy++) begin
    logic [LineW-1:0] first = pool_first + LineW'(copy) * CopyPitch;
    for (int m = 0; m < 32; m++) begin
      int offset = 32 * m + 13;
      nodes.push_back(first + LineW'(offset));
      nodes.push_back(first + HalfLines + LineW'((offset ^ int'(alias_offset)) % HalfLines));
    end
  end
endfunction

function automatic int rev_straddle_entries(input logic [LineW-1:0] nodes[$]);
  bit used[int];
  foreach (nodes[i]) used[int'(corr_index(nodes[i]))] = 1;
  return used.size();
endfunction

// The list walked twice in one order, one access every fourth cycle, with the second-pass
// figures taken by the monitor of the performance runs.
task automatic rev_straddle_run(input string name, input logic [LineW-1:0] order[$],
                                input bit enabled, output eng_perf_t result);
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
  for (int pass = 0; pass < 2; pass++)
    foreach (order[i]) begin
      direct_access(WalkPc, {order[i], 6'h0}, 1);
      direct_gap(3);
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
  $display("run %s %s: %0d accesses, %0d primary misses, %0d issued; second pass %0d primary misses, %0d prefetch hits (%0d late)",
           name, enabled ? "enabled" : "disabled", result.run.accesses,
           result.run.primary_misses, result.run.issued, result.pass_primary, result.pass_hits,
           result.pass_late);
  if (enabled) $display("run %s engines:%s", name, eng_engine_text());
  eng_pass_length = 0;
endtask

task automatic test_rev_corr_straddle();
  localparam int Nodes = 2048;
  localparam real Target = 0.50;
  localparam logic [LineW-1:0] StraddleFirst = 46'h1_FC00;  // pool 0x007F0000 to 0x0080FFFF
  localparam logic [LineW-1:0] PoolLines = 46'h800;
  logic [LineW-1:0] straddle[$], lower[$], order[$];
  int position[$];
  eng_perf_t straddle_on, straddle_off, lower_on, lower_off;
  real straddle_coverage, lower_coverage;

  watchdog_cycles = 2_000_000;
  eng_record = 0;

  // one shuffled order for both placements
  rev_straddle_nodes(StraddleFirst, straddle);
  foreach (straddle[i]) position.push_back(i);
  for (int i = position.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    int swap = position[i];
    position[i] = position[j];
    position[j] = swap;
  end
  foreach (position[i]) order.push_back(straddle[position[i]]);
  foreach (straddle[i]) lower.push_back(straddle[i] - PoolLines);

  rev_straddle_run("straddling 8 MiB", order, 0, straddle_off);
  rev_straddle_run("straddling 8 MiB", order, 1, straddle_on);
  foreach (order[i]) order[i] -= PoolLines;
  rev_straddle_run("one pool lower", order, 0, lower_off);
  rev_straddle_run("one pool lower", order, 1, lower_on);

  straddle_coverage = list_walk_coverage(straddle_on, straddle_off);
  lower_coverage = list_walk_coverage(lower_on, lower_off);
  $display("figure: rev_corr_straddle %0d nodes straddling 8 MiB on %0d correlation entries: second pass coverage %0.3f (%0d prefetch hits over %0d baseline misses), target %0.2f | one pool lower on %0d entries: %0.3f (%0d over %0d)",
           Nodes, rev_straddle_entries(straddle), straddle_coverage, straddle_on.pass_hits,
           straddle_off.pass_primary, Target, rev_straddle_entries(lower), lower_coverage,
           lower_on.pass_hits, lower_off.pass_primary);

  if (straddle.size() != Nodes) test_fail($sformatf("%0d nodes placed", straddle.size()));
  if (straddle_off.pass_primary < Nodes * 9 / 10 || lower_off.pass_primary < Nodes * 9 / 10)
    test_fail($sformatf("the baseline second pass missed %0d and %0d times for %0d nodes",
                        straddle_off.pass_primary, lower_off.pass_primary, Nodes));
  if (straddle_coverage < Target)
    test_fail($sformatf("second pass coverage %0.3f of the list straddling 8 MiB, below %0.2f",
                        straddle_coverage, Target));
endtask
