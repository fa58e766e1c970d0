// Remainder of the line modulo x^12 + x^6 + x^4 + x + 1, a linear 12-bit index that puts the
// two halves of a pool straddling 8 MiB on the same entries
function automatic logic [11:0] rev_straddle_linear_index(input logic [LineW-1:0] line);
  logic [11:0] power = 12'h001;
  logic [11:0] index = '0;
  for (int b = 0; b < LineW; b++) begin
    if (line[b]) index ^= power;
    power = power[11] ? {power[10:0], 1'b0} ^ 12'h053 : {power[10:0], 1'b0};
  end
  return index;
endfunction

// Nodes of a list whose pool straddles 8 MiB. The pool of 2,048 lines is copied 32 times, 16
// MiB apart, and each copy holds 64 nodes on 64 L2 sets, so the 2,048 nodes put 32 lines in
// each set and the second pass misses without prefetching. The 32 nodes of the lower half of a
// copy lie one per 2 KiB region, and the 32 of the upper half sit where the lower ones alias
// under the linear index.
function automatic void rev_straddle_nodes(input logic [LineW-1:0] pool_first,
                                           output logic [LineW-1:0] nodes[$]);
  localparam int Copies = 32;
  localparam int HalfLines = 1024;
  localparam logic [LineW-1:0] CopyPitch = 46'h4_0000;  // 16 MiB
  logic [11:0] alias_offset = rev_straddle_linear_index(
      pool_first
  ) ^ rev_straddle_linear_index(
      pool_first + HalfLines
  );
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

  corr_list_run("straddling 8 MiB", order, 0, straddle_off);
  corr_list_run("straddling 8 MiB", order, 1, straddle_on);
  foreach (order[i]) order[i] -= PoolLines;
  corr_list_run("one pool lower", order, 0, lower_off);
  corr_list_run("one pool lower", order, 1, lower_on);

  straddle_coverage = list_walk_coverage(straddle_on, straddle_off);
  lower_coverage = list_walk_coverage(lower_on, lower_off);
  $display(
      "figure: rev_corr_straddle %0d nodes straddling 8 MiB on %s: second pass coverage %0.3f (%0d prefetch hits over %0d baseline misses), target %0.2f | one pool lower on %s: %0.3f (%0d over %0d)",
      Nodes, corr_entries_text(straddle), straddle_coverage, straddle_on.pass_hits,
      straddle_off.pass_primary, Target, corr_entries_text(lower), lower_coverage, lower_on.pass_hits,
      lower_off.pass_primary);

  if (straddle.size() != Nodes) test_fail($sformatf("%0d nodes placed", straddle.size()));
  if (straddle_off.pass_primary < Nodes * 9 / 10 || lower_off.pass_primary < Nodes * 9 / 10)
    test_fail($sformatf(
              "the baseline second pass missed %0d and %0d times for %0d nodes",
              straddle_off.pass_primary,
              lower_off.pass_primary,
              Nodes
              ));
  if (straddle_coverage < Target)
    test_fail($sformatf(
              "second pass coverage %0.3f of the list straddling 8 MiB, below %0.2f",
              straddle_coverage,
              Target
              ));
endtask
