// Second-pass coverage of a list walked twice: prefetch hits of the enabled run over the
// primary misses of the disabled run.
function automatic real list_walk_coverage(input eng_perf_t enabled, input eng_perf_t baseline);
  return perf_ratio(enabled.pass_hits, baseline.pass_primary);
endfunction

function automatic string list_walk_text(input int nodes, input eng_perf_t enabled,
                                         input eng_perf_t baseline);
  return $sformatf("%0d nodes: second pass coverage %0.3f (%0d prefetch hits, %0d of them late, over %0d baseline misses), timeliness %0.3f; whole run coverage %0.3f, accuracy %0.3f, timeliness %0.3f (%0d issued)",
                   nodes, list_walk_coverage(enabled, baseline), enabled.pass_hits,
                   enabled.pass_late, baseline.pass_primary,
                   perf_ratio(enabled.pass_hits - enabled.pass_late, enabled.pass_hits),
                   perf_coverage(enabled.run, baseline.run), perf_accuracy(enabled.run),
                   perf_timely(enabled.run), enabled.run.issued);
endfunction

task automatic test_perf_list_walk();
  localparam int SmallNodes = 2048;
  localparam int LargeNodes = 40000;
  localparam real SmallTarget = 0.50;
  eng_perf_t small_on, small_off, large_on, large_off;
  real bound = 4096.0 / real'(LargeNodes);

  watchdog_cycles = 60_000_000;
  eng_record = 0;

  // Nodes 128 KiB apart on 2 MiB pages fill 64 sets of the L2 with 32 lines each, so the
  // second pass misses in every set without prefetching.
  eng_perf_trace("list_walk_2048", 1, 1, SmallNodes, small_on);
  eng_perf_trace("list_walk_2048", 1, 0, SmallNodes, small_off);
  eng_perf_trace($sformatf("list_walk_%0d", LargeNodes), 1, 1, LargeNodes, large_on);
  eng_perf_trace($sformatf("list_walk_%0d", LargeNodes), 1, 0, LargeNodes, large_off);

  $display("figure: perf_list_walk %s | %s, bound 4096 / nodes %0.3f",
           list_walk_text(SmallNodes, small_on, small_off),
           list_walk_text(LargeNodes, large_on, large_off), bound);

  if (small_off.pass_primary < SmallNodes * 9 / 10)
    test_fail($sformatf("the baseline second pass missed %0d times for %0d nodes",
                        small_off.pass_primary, SmallNodes));
  if (large_off.pass_primary < LargeNodes * 9 / 10)
    test_fail($sformatf("the baseline second pass missed %0d times for %0d nodes",
                        large_off.pass_primary, LargeNodes));
  if (list_walk_coverage(small_on, small_off) < SmallTarget)
    test_fail($sformatf("second pass coverage %0.3f of the %0d-node list, below %0.2f",
                        list_walk_coverage(small_on, small_off), SmallNodes, SmallTarget));
endtask
