// KERNEL TRACES
task automatic trace_targets(input string test, input string trace, output string missed);
  sys_run_t enabled, baseline, unused;
  trace_run(trace, 1, enabled, unused);
  trace_run(trace, 0, baseline, unused);
  figure($sformatf("%s %s %s, %0.1f cycles per L2 read", test, trace, summary(enabled, baseline),
                   ratio(enabled.cycles, enabled.reads)));
  missed = target_miss(trace, enabled, baseline);
endtask

task automatic test_sys_unit_stride();
  string missed;
  trace_targets("sys_unit_stride", "array_sweep", missed);
  if (missed != "") test_fail(missed);
endtask

task automatic test_sys_const_stride();
  string missed[2];
  trace_targets("sys_const_stride", "struct_stride_96", missed[0]);
  trace_targets("sys_const_stride", "struct_stride_160", missed[1]);
  foreach (missed[i]) if (missed[i] != "") test_fail(missed[i]);
endtask

task automatic test_sys_struct_strides();
  string missed[3];
  trace_targets("sys_struct_strides", "struct_stride_24", missed[0]);
  trace_targets("sys_struct_strides", "struct_stride_48", missed[1]);
  trace_targets("sys_struct_strides", "struct_stride_80", missed[2]);
  foreach (missed[i]) if (missed[i] != "") test_fail(missed[i]);
endtask

// LIST WALK
// The 2,048 nodes lie 128 KiB apart, 32 lines in each of 64 L2 sets, so the second pass misses
// in the L2 without prefetching. The core holds between the passes until the system is idle.
task automatic test_sys_list_walk();
  localparam int Nodes = 2048;
  sys_run_t enabled, enabled_first, baseline, baseline_first;
  longint used, late, misses;
  real coverage;

  trace_run("list_walk_2048", 1, enabled, enabled_first, Nodes);
  trace_run("list_walk_2048", 0, baseline, baseline_first, Nodes);
  used = enabled.first_uses + enabled.late_merges - enabled_first.first_uses -
      enabled_first.late_merges;
  late = enabled.late_merges - enabled_first.late_merges;
  misses = baseline.read_misses - baseline_first.read_misses;
  coverage = ratio(used, misses);
  figure($sformatf(
         "sys_list_walk list_walk_2048 second pass coverage %0.3f (%0d prefetch hits, %0d of them late, over %0d baseline misses), timeliness %0.3f; whole run %s",
         coverage, used, late, misses, ratio(used - late, used), summary(enabled, baseline)));

  if (misses < Nodes * 9 / 10)
    test_fail($sformatf("the baseline second pass missed %0d times for %0d nodes", misses, Nodes));
  if (coverage < ListWalkTarget)
    test_fail($sformatf("second pass coverage %0.3f below %0.2f", coverage, ListWalkTarget));
endtask

// SYNTHETIC STREAMS
// One PC reads count lines at a stride in order, group reads in one cycle every period cycles.
task automatic stream_run(input line_t base, input int stride, input int count, input int period,
                          input int group, input bit enabled, output sys_run_t run,
                          output longint worst_latency);
  localparam logic [PcW-1:0] StreamPc = 64'h8000_1040;
  longint start;
  fresh_run(enabled);
  for (int port = 0; port < NumPorts; port++) upstream[port].keep_completions = 1;
  feeder.period = period;
  feeder.group = group;
  for (int index = 0; index < count; index++)
    feeder.items.push_back(stream_item(base + line_t'(stride) * line_t'(index), StreamPc));
  start = cycle;
  wait_idle();
  run = '{default: 0};
  run.cycles = cycle - start;
  run.loads = count;
  read_counters(run);
  check_rest(run);
  $display(
      "run stream of %0d lines at %0d, %0d every %0d cycles, %s: %0d cycles, %0d reads, %0d read hits, %0d read misses, %0d merges, %0d prefetches, %0d dropped, %0d prefetch fills, %0d hints, %0d retries, %0d first uses, %0d late merges, %0d evicted unused, %0d cycles with the prefetch port not ready, %0d read-cycles waiting at a port",
      count, stride, group, period, enabled ? "enabled" : "disabled", run.cycles, run.reads, run.read_hits,
      run.read_misses, run.merges, run.prefetches, run.dropped, run.prefetch_fills, run.hints,
      run.retries, run.first_uses, run.late_merges, run.evicted_unused, issue_blocked,
      demand_blocked);
  worst_latency = 0;
  for (int port = 0; port < NumPorts; port++)
    foreach (upstream[port].completions[i])
      if (upstream[port].completions[i].latency > worst_latency)
        worst_latency = upstream[port].completions[i].latency;
endtask

// Strides of 4, 8 and 16 lines put one line in four in each bank, and so must the prefetches. The
// same streams with both ports' reads in one cycle are reported without a target, because the
// L2 observes reads of one cycle in bank order, so the engine can see such a pair reversed.
task automatic test_sys_strides_banks();
  int strides[3] = '{4, 8, 16};
  string missed = "";
  foreach (strides[s]) begin
    sys_run_t enabled, baseline, paired;
    longint worst;
    longint taken[int];
    string banks = "";
    line_t base = line_t'(64'h4000_0000 >> LineOffW) + line_t'(s) * line_t'(64'h8_0000);
    stream_run(base, strides[s], 1024, 8, 1, 1, enabled, worst);
    foreach (prefetches_of_bank[bank]) taken[bank] = prefetches_of_bank[bank];
    stream_run(base, strides[s], 1024, 8, 1, 0, baseline, worst);
    stream_run(base, strides[s], 1024, 16, 2, 1, paired, worst);
    for (int bank = 0; bank < Cfg.Banks; bank++) begin
      longint count = taken.exists(bank) ? taken[bank] : 0;
      banks = {banks, $sformatf("%s%0d", bank == 0 ? "" : ", ", count)};
      if (count * 2 * Cfg.Banks < enabled.prefetches && missed == "")
        missed = $sformatf("stride %0d lines: bank %0d took %0d of %0d prefetches", strides[s],
                           bank, count, enabled.prefetches);
    end
    figure($sformatf("sys_strides_banks stride %0d lines %s, prefetches taken by bank %s",
                     strides[s], summary(enabled, baseline), banks));
    figure($sformatf("sys_strides_banks stride %0d lines, both ports in one cycle (no target) %s",
                     strides[s], summary(paired, baseline)));
    if (missed == "") missed = target_miss($sformatf("stride %0d lines", strides[s]), enabled,
                                           baseline);
  end
  if (missed != "") test_fail(missed);
endtask

// EVENT RATE
// A unit-stride stream at one read every three and four cycles, and at one read every two cycles,
// the specification's limit of one filled prefetch every two cycles. The stride engine runs static
// at distance 64 and degree 8, because the reset levels lead a stream this fast by too few lines
// to cover it. In every phase each fill done must arrive, after a flush every filled prefetch
// must have had its use or eviction reported, and no read may wait at a port longer in all than
// in the same stream without the engine. The ports do not show why a read waits, so a wait is
// charged to the engine's traffic, event space included.

task automatic event_rate_phase(input int period, output string missed);
  localparam int Lines = 8192;
  sys_run_t run, baseline;
  longint worst, baseline_worst, baseline_blocked, enabled_blocked;
  longint hits = 0, hit_sum = 0, hit_worst = 0;
  logic [31:0] value;
  longint reported;
  line_t base = line_t'(64'h4000_0000 >> LineOffW);

  stream_run(base, 1, Lines, period, 1, 0, baseline, baseline_worst);
  baseline_blocked = demand_blocked;
  stream_run(base, 1, Lines, period, 1, 1, run, worst);
  enabled_blocked = demand_blocked;
  for (int port = 0; port < NumPorts; port++)
    foreach (upstream[port].completions[i])
      if (first_use_line.exists(upstream[port].completions[i].line)) begin
        longint latency = upstream[port].completions[i].latency;
        hits++;
        hit_sum += latency;
        if (latency > hit_worst) hit_worst = latency;
      end

  reg_write(1, RegCmd, CmdFlush);
  do reg_read(1, RegStatus, value); while (value & StatusFlushBusy);
  wait_idle();
  run.evicted_unused = events_of[FbEvictUnused];
  reported = run.first_uses + run.late_merges + run.evicted_unused;

  figure($sformatf(
         "%s one read every %0d cycles: %0.3f covered lines a cycle (%0d first uses and %0d late merges of %0d lines in %0d cycles, %0d without the engine), %0.3f events a cycle, prefetch port not ready in %0d cycles, reads waiting at a port %0d read-cycles (%0d without the engine), prefetch-hit latency mean %0.1f and worst %0d cycles, worst read latency %0d cycles (%0d without the engine), %0d fill dones for %0d prefetches, %0d uses or evictions for %0d prefetch fills",
         test_name, period, ratio(run.first_uses + run.late_merges, run.cycles), run.first_uses,
         run.late_merges, Lines, run.cycles, baseline.cycles,
         ratio(run.fill_dones + run.first_uses + run.late_merges, run.cycles), issue_blocked,
         enabled_blocked, baseline_blocked, ratio(hit_sum, hits), hit_worst, worst,
         baseline_worst, run.fill_dones, run.prefetches, reported, run.prefetch_fills));

  missed = "";
  if (reported != run.prefetch_fills)
    missed = $sformatf("every %0d cycles: %0d uses or evictions reported for %0d prefetch fills",
                       period, reported, run.prefetch_fills);
  else if (enabled_blocked > baseline_blocked)
    missed = $sformatf(
        "every %0d cycles: reads waited %0d read-cycles at a port, %0d without the engine", period,
        enabled_blocked, baseline_blocked);
endtask

task automatic test_sys_event_rate();
  string missed[2];
  stride_static = eng_row(64, 8);
  event_rate_phase(3, missed[0]);
  event_rate_phase(4, missed[1]);
  foreach (missed[i]) if (missed[i] != "") test_fail(missed[i]);
endtask

task automatic test_sys_event_limit();
  string missed;
  stride_static = eng_row(64, 8);
  event_rate_phase(2, missed);
  if (missed != "") test_fail(missed);
endtask

// PEAK ISSUE RATE
// Eight unit-stride streams, each with its own PC and 2 MiB region, interleaved and read two a
// cycle, with the stride engine static at distance 64 and degree 8. Each stream start asks for
// 64 lines, and the stride, stream and spatial engines all train on the streams, so the engine
// offers a prefetch in most cycles and the prefetch port's event budget binds.
localparam int PeakStreams = 8;
localparam int PeakLines = 1024;  // of each stream
localparam logic [PcW-1:0] PeakPc = 64'h8000_2000;

task automatic issue_peak_run(input bit enabled, output sys_run_t run);
  longint start;
  fresh_run(enabled);
  for (int port = 0; port < NumPorts; port++) upstream[port].keep_completions = 1;
  feeder.period = 1;
  feeder.group = NumPorts;
  for (int index = 0; index < PeakLines; index++)
    for (int stream = 0; stream < PeakStreams; stream++)
      feeder.items.push_back(stream_item(
          line_t'(64'h4000_0000 >> LineOffW) + line_t'(stream) * line_t'(64'h8_0000) +
          line_t'(index), PeakPc + 4 * stream));
  start = cycle;
  wait_idle();
  run = '{default: 0};
  run.cycles = cycle - start;
  run.loads = PeakStreams * PeakLines;
  read_counters(run);
  check_rest(run);
  $display(
      "run issue peak %s: %0d cycles, %0d reads, %0d read hits, %0d read misses, %0d merges, %0d prefetches, %0d dropped, %0d prefetch fills, %0d hints, %0d retries, %0d first uses, %0d late merges, %0d evicted unused",
      enabled ? "enabled" : "disabled", run.cycles, run.reads, run.read_hits, run.read_misses,
      run.merges, run.prefetches, run.dropped, run.prefetch_fills, run.hints, run.retries,
      run.first_uses, run.late_merges, run.evicted_unused);
endtask

task automatic test_sys_issue_peak();
  sys_run_t run, baseline;
  longint baseline_waits;
  longint hits = 0, hits_within = 0, hit_sum = 0, hit_worst = 0;
  longint reads = 0, read_sum = 0, read_worst = 0;
  logic [31:0] timeouts, status;
  string missed = "";

  stride_static = eng_row(64, 8);
  issue_peak_run(0, baseline);
  baseline_waits = demand_blocked;
  issue_peak_run(1, run);

  // Hits are reads first observed as hits, and prefetch hits that reported a first use.
  for (int port = 0; port < NumPorts; port++)
    foreach (upstream[port].completions[i]) begin
      completion_t done = upstream[port].completions[i];
      if (done.op != ReqRead) continue;
      reads++;
      read_sum += done.latency;
      if (done.latency > read_worst) read_worst = done.latency;
      if (first_use_line.exists(done.line) ||
          (observed_kind.exists(done.line) && observed_kind[done.line] == AccHit)) begin
        hits++;
        hit_sum += done.latency;
        if (done.latency <= HitLatencyLimit) hits_within++;
        if (done.latency > hit_worst) hit_worst = done.latency;
      end
    end
  reg_read(0, EngCntTimeout, timeouts);
  reg_read(0, EngRegStatus, status);

  figure($sformatf(
         "sys_issue_peak %0d streams of %0d lines, two reads a cycle: %0d cycles (%0d without the engine), prefetch offered in %0d cycles and taken in %0d (%0.3f a cycle, %0d L2 fills), port not ready in %0d, longest run taken %0d, %0d taken with the event budget below two, %0d fill dones for %0d prefetches (%0d of no open prefetch, %0d lines still owed), engine timeouts %0d",
         PeakStreams, PeakLines, run.cycles, baseline.cycles, issue_offered, run.prefetches,
         ratio(run.prefetches, run.cycles), prefetch_fill_l2, issue_blocked, take_run_longest,
         budget_overdrawn, run.fill_dones, run.prefetches, fill_done_unmatched,
         fill_done_owed.size(), timeouts));
  figure($sformatf(
         "sys_issue_peak %s; reads waiting at a port %0d read-cycles (%0d without the engine), read latency mean %0.1f and worst %0d cycles, %0d hits of which %0d within %0d cycles, hit latency mean %0.1f and worst %0d cycles",
         summary(run, baseline), demand_blocked, baseline_waits, ratio(read_sum, reads),
         read_worst, hits, hits_within, HitLatencyLimit, ratio(hit_sum, hits), hit_worst));

  if (budget_overdrawn > 0)
    missed = $sformatf("%0d prefetches taken with the event budget below two credits, first in cycle %0d",
                       budget_overdrawn, budget_first_overdrawn);
  else if (fill_done_unmatched > 0 || fill_done_owed.size() > 0)
    missed = $sformatf("%0d fill dones of a line with no prefetch open, %0d lines without one",
                       fill_done_unmatched, fill_done_owed.size());
  else if (timeouts != 0 || (status & EngStatusTimeout) != 0)
    missed = $sformatf("engine counts %0d in-flight timeouts (STATUS 0x%08h)", timeouts, status);
  if (missed != "") test_fail(missed);
endtask

// DISPATCH
task automatic run_test(input string name);
  case (name)
    "sys_unit_stride": test_sys_unit_stride();
    "sys_const_stride": test_sys_const_stride();
    "sys_struct_strides": test_sys_struct_strides();
    "sys_list_walk": test_sys_list_walk();
    "sys_strides_banks": test_sys_strides_banks();
    "sys_event_rate": test_sys_event_rate();
    "sys_event_limit": test_sys_event_limit();
    "sys_issue_peak": test_sys_issue_peak();
    default: test_fail($sformatf("unknown test %s", name));
  endcase
endtask
