// Records of 256 bytes at random 256-byte slots of random 4 KiB pages, each read by one copy
// PC in 8-byte steps, a load every second cycle as a loop that also stores would, with gap
// empty cycles after each record
task automatic rev_copy_records(input logic [PcW-1:0] pc, input logic [PaW-1:0] records[$],
                                input int gap);
  foreach (records[r]) begin
    for (int step = 0; step < 32; step++) begin
      direct_access(pc, records[r] + PaW'(8 * step), 0);
      direct_gap(1);
    end
    direct_gap(gap);
  end
endtask

// One copy run from a fresh L2 and a reset block after the table sweep. Returns the L2 model's
// coverage numerator (first uses and late merges) and its primary misses.
task automatic rev_copy_run(input string name, input int unsigned ctrl, input bit exact,
                            input logic [PaW-1:0] records[$], output longint used,
                            output longint primary, output longint by_engine[NumEngines],
                            output longint covered_replays);
  localparam logic [PcW-1:0] CopyPc = 64'h0000_0000_800B_0040;
  bit covered_line[logic [LineW-1:0]];
  int first_issue;
  perf_fresh(30);
  if (ctrl != CtrlReset) reg_write(RegCtrl, ctrl);
  eng_sweep_done();
  set_exact(exact);
  for (int engine = 0; engine < NumEngines; engine++) eng_issued_by[engine] = 0;
  first_issue = eng_issues.size();
  rev_copy_records(CopyPc, records, 24);
  wait_traffic_done();
  wait_idle();

  // the third and fourth lines of a record are the ones the stride engine covers
  foreach (records[r]) begin
    covered_line[line_of(records[r]) + 2] = 1;
    covered_line[line_of(records[r]) + 3] = 1;
  end
  covered_replays = 0;
  for (int i = first_issue; i < eng_issues.size(); i++)
    if (eng_issues[i].source == EngSpatial && covered_line.exists(eng_issues[i].line))
      covered_replays++;
  if (exact) check_exact_clean();
  set_exact(0);
  used = l2.first_uses + l2.late_merges;
  primary = perf_primary_misses;
  foreach (by_engine[engine]) by_engine[engine] = eng_issued_by[engine];
  $display("run %s CTRL 0x%03h: %0d primary misses, %0d first uses, %0d late merges, %0d taken (stride %0d, stream %0d, spatial %0d, correlation %0d), %0d spatial requests for covered lines",
           name, ctrl, primary, l2.first_uses, l2.late_merges, l2.prefetches_accepted,
           by_engine[0], by_engine[1], by_engine[2], by_engine[3], covered_replays);
endtask

task automatic test_rev_record_copy();
  localparam int Records = 400;
  logic [PaW-1:0] records[$];
  longint base_used, base_primary, all_used, all_primary, off_used, off_primary;
  longint base_by[NumEngines];
  longint all_by[NumEngines];
  longint off_by[NumEngines];
  longint base_covered, all_covered, off_covered;
  real coverage_all, coverage_off;
  logic [31:0] value;

  watchdog_cycles = 2_000_000;
  for (int r = 0; r < Records; r++)
    records.push_back({line_of(52'h4_0000_0000) + LineW'(r) * 46'h1_0040 +
                       LineW'(rng.range(0, 15)) * 64 + LineW'(4 * rng.range(0, 15)), 6'h0});

  rev_copy_run("disabled", CtrlReset & ~32'h1, 0, records, base_used, base_primary, base_by,
               base_covered);
  rev_copy_run("every engine", CtrlReset, 1, records, all_used, all_primary, all_by,
               all_covered);

  // Covered accesses only set footprint bits in the generation that the record's first line
  // opened, so a later record at the same offset must replay the lines the stride engine covered
  if (all_covered == 0) test_fail("the spatial engine replayed none of the covered lines");
  rev_check_counter("every engine", cnt_eng(EngSpatial, CntIntakeDrop), value);
  rev_copy_run("stride engine off", CtrlReset & ~ctrl_enable(EngStride), 1, records, off_used,
               off_primary, off_by, off_covered);

  coverage_all = perf_ratio(all_used, base_primary);
  coverage_off = perf_ratio(off_used, base_primary);
  $display("figure: rev_record_copy %0d records: coverage %0.3f with every engine, %0.3f with the stride engine off (%0d and %0d used over %0d primary misses), %0d spatial requests for covered lines",
           Records, coverage_all, coverage_off, all_used, off_used, base_primary, all_covered);
  if (base_primary < 4 * Records * 9 / 10)
    test_fail($sformatf("the disabled run missed %0d times for %0d records", base_primary,
                        Records));
  if (coverage_all < coverage_off)
    test_fail($sformatf("coverage %0.3f with every engine, below %0.3f with the stride engine off",
                        coverage_all, coverage_off));
endtask
