// Event budget of the prefetch port, seen at the port alone
longint budget_taken[$];  // cycles of the transfers of a run
fill_e budget_kind[$];

// Index i walks the banks, then the sets, so that no set holds more than a few lines of the test
function automatic line_t budget_line(int index);
  return line_at(index % Cfg.Banks, (index / Cfg.Banks) % Cfg.SetsPerBank,
                 64'h7000 + 64'(index / (Cfg.Banks * Cfg.SetsPerBank)));
endfunction

// Ready of the cycle, then ready again with every other mix of valid and kind and a random line
// offered in the same cycle. The offered prefetch is put back before the rising edge.
task automatic budget_probe(output bit ready, output bit valid, output fill_e kind);
  bit offered_valid = prefetch_valid;
  issue_req_t offered = prefetch;
  #1;
  ready = prefetch_ready;
  valid = prefetch_valid;
  kind = prefetch.fill;
  for (int mix = 0; mix < 4; mix++) begin
    if (mix == 2 * int'(kind) + int'(valid)) continue;
    prefetch_valid = mix[0];
    prefetch.fill = fill_e'(mix[1]);
    prefetch.line = line_t'(rng.next());
    #1;
    if (prefetch_ready !== ready)
      test_fail($sformatf("prefetch ready %b with valid %b and fill %0d offered, %b with valid %b and fill %0d",
                          ready, valid, kind, prefetch_ready, prefetch_valid, prefetch.fill));
  end
  prefetch_valid = offered_valid;
  prefetch = offered;
endtask

// Called at a falling edge with the prefetches queued. Samples every cycle until count of them
// are taken, and checks that ready follows the credits, in every cycle or from the first cycle
// with ready high.
task automatic budget_run(input int count, input bit from_ready, output longint first_ready,
                          output int first_credits);
  longint start = cycle;
  budget_taken.delete();
  budget_kind.delete();
  first_ready = -1;
  first_credits = -1;
  forever begin
    bit ready;
    bit valid;
    fill_e kind;
    int credits = event_budget;
    budget_probe(ready, valid, kind);
    if (!valid) test_fail("no prefetch offered in a cycle of the run");
    if (ready && first_ready < 0) begin
      first_ready = cycle;
      first_credits = credits;
    end
    if ((!from_ready || first_ready >= 0) && ready != (credits >= 2))
      test_fail($sformatf("prefetch ready %b with %0d event credits", ready, credits));
    if (ready) begin
      budget_taken.push_back(cycle);
      budget_kind.push_back(kind);
    end
    if (budget_taken.size() == count) break;
    if (cycle - start > 4000) test_fail("the run did not end");
    @(negedge clk);
  end
endtask

// Takes in consecutive cycles from index from, up to index last
function automatic int budget_streak(int from, int last);
  int index = from + 1;
  while (index <= last && budget_taken[index] == budget_taken[index-1] + 1) index++;
  return index - from;
endfunction

function automatic void expect_gaps(string what, int from, int to, int gap);
  for (int index = from; index <= to; index++)
    if (budget_taken[index] - budget_taken[index-1] != gap)
      test_fail($sformatf("%s: prefetch %0d taken %0d cycles after the one before, expected %0d",
                          what, index, budget_taken[index] - budget_taken[index-1], gap));
endfunction

task automatic test_l2_event_budget();
  int credits = int'(Cfg.EventCredits);
  int pairs = 16;
  int l2_count = credits - 1 + pairs;  // L2-fill prefetches from a full budget
  int llc_count = 32;
  int after_count = 8;  // L2-fill prefetches after the LLC-only ones
  int drain_count = credits - 1 + 8;  // after the engine reset
  int streak;
  int first_credits;
  longint first_ready;
  longint reset_cycle;

  // The lines rotate over the banks, so a prefetch queue gets one prefetch in Banks cycles, and
  // a one-cycle memory keeps the MSHRs and event FIFOs turning over. Queue room and event margin
  // then never hold the port, and ready follows the budget alone.
  memory.read_latency_min = 1;
  memory.read_latency_max = 1;
  memory.oldest_first = 1;
  wait_sweep();
  expect_count("event credits after the sweep", event_budget, credits);

  // L2-fill prefetches of absent lines, then LLC-only ones, then L2-fill ones, every cycle
  for (int index = 0; index < l2_count; index++)
    prefetcher.prefetch(budget_line(index), FillL2, engine_e'(index % 4));
  for (int index = 0; index < llc_count; index++)
    prefetcher.prefetch(budget_line(l2_count + index), FillLlc, engine_e'(index % 4));
  for (int index = 0; index < after_count; index++)
    prefetcher.prefetch(budget_line(l2_count + llc_count + index), FillL2, EngSpatial);
  @(negedge clk);
  budget_run(l2_count + llc_count + after_count, 0, first_ready, first_credits);
  if (budget_taken[0] != first_ready) test_fail("the first prefetch was not taken at once");

  streak = budget_streak(0, l2_count - 1);
  figure($sformatf("L2-fill prefetches of absent lines offered every cycle from a full budget: %0d taken in a row (EventCredits - 1 = %0d), then %0d in %0d cycles, one every %.2f cycles, l2_event_budget",
                   streak, credits - 1, l2_count - streak,
                   budget_taken[l2_count-1] - budget_taken[streak-1],
                   real'(budget_taken[l2_count-1] - budget_taken[streak-1]) /
                       real'(l2_count - streak)));
  expect_count("L2-fill prefetches taken in a row from a full budget", streak, credits - 1);
  expect_gaps("L2-fill prefetches after the first run", streak, l2_count - 1, 2);

  // The last L2-fill prefetch leaves one credit, and each LLC-only one costs the credit it gains
  streak = budget_streak(l2_count, l2_count + llc_count - 1);
  figure($sformatf("LLC-only prefetches offered every cycle at 2 event credits: %0d taken in %0d cycles, l2_event_budget",
                   llc_count, budget_taken[l2_count+llc_count-1] - budget_taken[l2_count] + 1));
  expect_gaps("first LLC-only prefetch", l2_count, l2_count, 2);
  expect_count("LLC-only prefetches taken in a row", streak, llc_count);
  expect_gaps("first L2-fill prefetch after the LLC-only ones", l2_count + llc_count,
              l2_count + llc_count, 1);
  expect_gaps("L2-fill prefetches after the LLC-only ones", l2_count + llc_count + 1,
              l2_count + llc_count + after_count - 1, 2);
  foreach (budget_kind[index])
    if (budget_kind[index] != (index >= l2_count && index < l2_count + llc_count ? FillLlc : FillL2))
      test_fail($sformatf("prefetch %0d taken out of order", index));

  // Present lines drop at their lookup and hold no MSHR, so the drain after the engine reset
  // ends soon and leaves credits below the full budget
  wait_idle();
  for (int index = 0; index < credits + drain_count; index++) upstream[0].read(budget_line(index));
  wait_done();
  wait_idle();
  expect_count("event credits after the reads", event_budget, credits);
  for (int index = 0; index < credits; index++)
    prefetcher.prefetch(budget_line(index), FillL2, EngCorr);
  @(negedge clk);
  budget_run(credits, 0, first_ready, first_credits);

  // one cycle of engine reset at one credit
  @(negedge clk);
  expect_count("event credits before the engine reset", event_budget, 1);
  reset_cycle = cycle;
  pf_rst_ni = 0;
  prefetcher.clear();
  for (int index = 0; index < drain_count; index++)
    prefetcher.prefetch(budget_line(credits + index), FillL2, EngStream);
  engine_release_next = 1;
  @(negedge clk);
  pf_rst_ni = 1;
  engine_release_next = 0;
  budget_run(drain_count, 1, first_ready, first_credits);
  streak = budget_streak(0, drain_count - 1);
  figure($sformatf("L2-fill prefetches offered every cycle after a one-cycle engine reset at 1 event credit: ready %0d cycles after the reset with %0d credits, %0d taken in a row, l2_event_budget",
                   first_ready - reset_cycle, first_credits, streak));
  if (first_credits >= credits)
    test_fail($sformatf("%0d event credits at the end of the drain, so a budget refilled by the engine reset would pass",
                        first_credits));
  if (budget_taken[0] != first_ready) test_fail("no prefetch taken as ready rose");
  expect_count("L2-fill prefetches taken in a row after the engine reset", streak,
               first_credits - 1);
  expect_gaps("L2-fill prefetches after the engine reset", streak, drain_count - 1, 2);
endtask
