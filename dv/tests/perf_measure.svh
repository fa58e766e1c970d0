// TARGETS
localparam real PerfCoverageTarget = 0.90;
localparam real PerfAccuracyTarget = 0.80;
localparam real PerfTimelyTarget = 0.80;

typedef struct {
  string  trace;
  bit     large_page;
  bit     enabled;
  longint cycles;
  longint accesses;
  longint new_lines;
  longint primary_misses;  // demand accesses that opened an L2 miss
  longint misses;  // the L2 model's count, merges into demand misses included
  longint first_uses;
  longint late_merges;
  longint issued;
  longint level_accesses[NumLevels];
} perf_run_t;

// MONITOR
// Counts at the falling edge from the training port and the L2 model. A demand miss is a
// primary miss when the MSHR it found is not the one an earlier miss of that line found.
bit                       perf_monitor_on;
longint                   perf_accesses;
longint                   perf_primary_misses;
longint                   perf_level_accesses[NumLevels];
longint                   perf_l2_fill_issues;
longint                   perf_llc_issues;
bit                       perf_line_seen[logic [LineW-1:0]];
bit                       perf_line_issued[logic [LineW-1:0]];
apf_l2_mshr               perf_miss_mshr[logic [LineW-1:0]];

always @(negedge clk) begin
  if (perf_monitor_on && rst_ni && l2 != null) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (train[lane].valid) begin
        logic [LineW-1:0] line;
        line = train[lane].addr[PaW-1:LineOffW];
        perf_accesses++;
        perf_level_accesses[apf_model_level(0)]++;
        perf_line_seen[line] = 1;
        if (train[lane].kind == AccMiss && l2.mshrs.exists(line)) begin
          if (!perf_miss_mshr.exists(line) || perf_miss_mshr[line] != l2.mshrs[line]) begin
            perf_primary_misses++;
            perf_miss_mshr[line] = l2.mshrs[line];
          end
        end
      end
    end
  end
end

// PER-ENGINE EPOCH FIGURES
// Running totals of the L2 model's per-source numbers and the model's levels, taken at every
// epoch end the model counts.
typedef struct {
  longint taken[NumEngines];
  longint taken_l2[NumEngines];
  longint used[NumEngines];
  int     level[NumEngines];
} perf_epoch_t;

perf_epoch_t perf_epochs[$];
longint      perf_epochs_seen;

always @(negedge clk) begin
  if (perf_monitor_on && rst_ni && l2 != null &&
      longint'(apf_model_counter(CntEpoch)) != perf_epochs_seen) begin
    perf_epoch_t totals;
    perf_epochs_seen = apf_model_counter(CntEpoch);
    for (int engine = 0; engine < NumEngines; engine++) begin
      totals.taken[engine] = l2.source_taken[engine];
      totals.taken_l2[engine] = l2.source_taken_l2[engine];
      totals.used[engine] = l2.source_first_uses[engine] + l2.source_late_merges[engine];
      totals.level[engine] = apf_model_level(engine);
    end
    perf_epochs.push_back(totals);
  end
end

// Per epoch and engine present: requests taken (L2 fills among them), used, level after
function automatic string perf_epoch_text();
  string text = "";
  foreach (perf_epochs[i]) begin
    text = {text, $sformatf(" | epoch %0d", i + 1)};
    for (int engine = 0; engine < NumEngines; engine++) begin
      longint taken = perf_epochs[i].taken[engine];
      longint taken_l2 = perf_epochs[i].taken_l2[engine];
      longint used = perf_epochs[i].used[engine];
      if (!engine_built(engine)) continue;
      if (i > 0) begin
        taken -= perf_epochs[i-1].taken[engine];
        taken_l2 -= perf_epochs[i-1].taken_l2[engine];
        used -= perf_epochs[i-1].used[engine];
      end
      text = {text, $sformatf(" %s %0d (%0d L2) used %0d level %0d",
                              regs_engine_name(engine), taken, taken_l2, used,
                              perf_epochs[i].level[engine])};
    end
  end
  return text;
endfunction

// Totals of one run per engine present
function automatic string perf_engine_text();
  string text = "";
  for (int engine = 0; engine < NumEngines; engine++) begin
    if (!engine_built(engine)) continue;
    text = {text, $sformatf(" %s taken %0d (%0d L2) used %0d (first uses %0d, late merges %0d)",
                            regs_engine_name(engine), l2.source_taken[engine],
                            l2.source_taken_l2[engine],
                            l2.source_first_uses[engine] + l2.source_late_merges[engine],
                            l2.source_first_uses[engine], l2.source_late_merges[engine])};
  end
  return text;
endfunction

always @(posedge clk) begin
  if (perf_monitor_on && rst_ni && issue_valid && issue_ready) begin
    perf_line_issued[issue.line] = 1;
    if (issue.fill == FillL2) perf_l2_fill_issues++;
    else perf_llc_issues++;
  end
end

function automatic void perf_monitor_clear();
  perf_accesses = 0;
  perf_primary_misses = 0;
  perf_l2_fill_issues = 0;
  perf_llc_issues = 0;
  foreach (perf_level_accesses[level]) perf_level_accesses[level] = 0;
  perf_line_seen.delete();
  perf_line_issued.delete();
  perf_miss_mshr.delete();
  perf_epochs.delete();
  perf_epochs_seen = 0;
endfunction

function automatic real perf_ratio(longint numerator, longint denominator);
  return denominator > 0 ? real'(numerator) / real'(denominator) : 0.0;
endfunction

function automatic bit perf_line_was_issued(logic [PaW-1:0] addr);
  return perf_line_issued.exists(addr[PaW-1:LineOffW]);
endfunction

// FRESH ENVIRONMENT
// Checks and drops the old L2 and core models, then resets the block. Every run starts from
// an empty L2 because the traces share their data addresses.
task automatic perf_fresh(input int latency = 60);
  string reason;
  wait_idle();
  reason = l2.final_check();
  if (reason != "") test_fail(reason);
  l2.report();
  l2 = new(rng);
  l2.memory_latency = latency;
  core = new(l2);
  reset_dut(5);
  perf_monitor_clear();
  perf_monitor_on = 1;
endtask

// TRACE RUN
int unsigned perf_ctrl = CtrlReset;  // CTRL of the enabled runs

task automatic perf_trace(input string name, input bit large_page, input bit enabled,
                          output perf_run_t run);
  longint start;
  string mode = "enabled";
  longint unsigned burst_drops, queue_full;

  perf_fresh(60);
  if (enabled && perf_ctrl != CtrlReset) reg_write(RegCtrl, perf_ctrl);
  if (!enabled) begin
    mode = "disabled";
    reg_write(RegCtrl, CtrlReset & ~32'h1);
  end
  start = cycle;
  run_trace(name, large_page);
  wait_traffic_done(4_000_000);
  run.cycles = cycle - start;
  wait_idle();

  run.trace = name;
  run.large_page = large_page;
  run.enabled = enabled;
  run.accesses = perf_accesses;
  run.new_lines = perf_line_seen.size();
  run.primary_misses = perf_primary_misses;
  run.misses = l2.demand_misses;
  run.first_uses = l2.first_uses;
  run.late_merges = l2.late_merges;
  run.issued = l2.prefetches_accepted;
  foreach (perf_level_accesses[level]) run.level_accesses[level] = perf_level_accesses[level];
  read_engine_sum(CntBurstDrop, burst_drops);
  read_engine_sum(CntQueueFullDrop, queue_full);
  $display("run %s %s %s: %0d cycles, %0d accesses, %0d new lines, %0d primary misses, %0d misses, %0d first uses, %0d late merges, %0d issued, %0d burst drops, %0d queue-full drops",
           name, large_page ? "2M" : "4K", mode, run.cycles,
           run.accesses, run.new_lines, run.primary_misses, run.misses, run.first_uses,
           run.late_merges, run.issued, burst_drops, queue_full);
  if (enabled) begin
    $display("run %s %s engines:%s", name, large_page ? "2M" : "4K", perf_engine_text());
    $display("run %s %s epochs:%s", name, large_page ? "2M" : "4K", perf_epoch_text());
  end
endtask

// FIGURES
function automatic real perf_coverage(perf_run_t run, perf_run_t baseline);
  return perf_ratio(run.first_uses + run.late_merges, baseline.primary_misses);
endfunction

function automatic real perf_accuracy(perf_run_t run);
  return perf_ratio(run.first_uses + run.late_merges, run.issued);
endfunction

function automatic real perf_timely(perf_run_t run);
  return perf_ratio(run.first_uses, run.first_uses + run.late_merges);
endfunction

// Distance of the reset level rows in lines, weighted by the accesses made at each level.
function automatic real perf_distance_lines(perf_run_t run, int step_bytes);
  real sum = 0.0;
  longint total = 0;
  real step_lines = real'(step_bytes < 64 ? 64 : step_bytes) / 64.0;
  foreach (run.level_accesses[level]) begin
    sum += real'(run.level_accesses[level]) * real'(4 << level) * step_lines;
    total += run.level_accesses[level];
  end
  return total > 0 ? sum / real'(total) : 0.0;
endfunction

function automatic string perf_summary(perf_run_t run, perf_run_t baseline);
  return $sformatf("%s coverage %0.3f accuracy %0.3f timely %0.3f (baseline %0d primary misses, %0d misses; %0d first uses, %0d late merges, %0d issued)",
                   run.large_page ? "2M" : "4K", perf_coverage(run, baseline), perf_accuracy(run),
                   perf_timely(run), baseline.primary_misses, baseline.misses, run.first_uses,
                   run.late_merges, run.issued);
endfunction

// Returns the first missed target, or an empty string.
function automatic string perf_target_miss(perf_run_t run, perf_run_t baseline);
  if (perf_coverage(run, baseline) < PerfCoverageTarget)
    return $sformatf("%s coverage %0.3f below %0.2f", run.trace, perf_coverage(run, baseline),
                     PerfCoverageTarget);
  if (perf_accuracy(run) < PerfAccuracyTarget)
    return $sformatf("%s accuracy %0.3f below %0.2f", run.trace, perf_accuracy(run),
                     PerfAccuracyTarget);
  if (perf_timely(run) < PerfTimelyTarget)
    return $sformatf("%s timeliness %0.3f below %0.2f", run.trace, perf_timely(run),
                     PerfTimelyTarget);
  return "";
endfunction

// EPOCH SAMPLING
// Waits for the access that ends the given epoch, counted from the last reset.
task automatic perf_wait_epoch(input int epoch, input int length,
                               input longint timeout = 2_000_000);
  longint start = cycle;
  while (perf_accesses < longint'(epoch) * length) begin
    @(negedge clk);
    if (cycle - start > timeout) test_fail($sformatf("epoch %0d never ended", epoch));
  end
endtask

// Reads LEVELS well clear of a boundary and compares it with the model.
task automatic perf_check_levels(input string where, output int level);
  logic [31:0] value;
  wait_cycles(20);
  reg_read(RegLevels, value);
  level = apf_model_level(0);
  if (value[2:0] != level)
    test_fail($sformatf("%s: LEVELS shows stride level %0d, model %0d", where, value[2:0], level));
endtask
