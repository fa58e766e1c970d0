// Feedback for a line whose table entry was evicted. For each engine alone, in exact mode:
// train it, make its last requests slow, replace the table state that proposed them, then
// demand one slow line (late merge), demand one filled line (first use) and push another filled
// line out of its L2 set (evicted unused). Tokens are compared with the requests still waiting
// for their fill done, the usage counters with the port, and the model checks every later
// candidate, so a table changed by the feedback shows up as a wrong request.
localparam int EvictedSlowLatency = 1500;

logic [PcW-1:0] evicted_next_pc = 64'h9000_0000;

// A PC used once, in a stride set of its own
function automatic logic [PcW-1:0] evicted_fresh_pc();
  evicted_next_pc += 64'h4_0004;
  return evicted_next_pc;
endfunction

task automatic evicted_check_tokens(input string where);
  logic [31:0] value;
  longint start = cycle;
  int quiet = 0;
  // the in-flight count is read only after 16 cycles without a handshake or a fill done
  while (quiet < 16) begin
    @(negedge clk);
    if ((issue_valid && issue_ready) || (feedback.valid && feedback.kind == 0)) quiet = 0;
    else quiet++;
    if (cycle - start > 4000) test_fail($sformatf("%s: the issue port never went quiet", where));
  end
  reg_read(RegStatus, value);
  if (longint'(value[5:0]) != regs_outstanding)
    test_fail($sformatf(
              "%s: STATUS shows %0d in flight, %0d requests wait for their fill done",
              where,
              value[5:0],
              regs_outstanding
              ));
endtask

task automatic evicted_train(input int engine, input int step, input logic [PaW-1:0] base,
                             input logic [LineW-1:0] corr_lines[$]);
  case (engine)
    EngStride: regs_stride_traffic(64'h8004_0000, base + PaW'(step) * 52'h1000, 24, 1, 4);
    EngStream: regs_stream_traffic(base + PaW'(step) * 52'h1000, 24, 1, 4);
    // The first 64 regions store the footprint unconfirmed and the next 64, which read it,
    // store it confirmed, so the regions after them replay it.
    EngSpatial: begin
      if (step == 0) regs_spatial_traffic(64'h8004_1000, base, 130, 1, 2);
      for (int region = 0; region < 3; region++)
      direct_access(
          64'h8004_1000,
          base + 52'h10_0000 + PaW'(3 * step + region) * 52'h1000 + PaW'(RegsFootprint[0] * 64), 1);
    end
    // One pass records the successors without predicting any, so none of them enters the
    // recent-issue filter, and the set has evicted them all by its end. Single visits then
    // predict successors that are not demanded again. They visit the first lines of the pass,
    // because the recent-line filter still holds its last 32 lines.
    default:
    case (step)
      0: begin
        regs_corr_traffic(corr_lines, 1, 4);
        wait_traffic_done();
        regs_demanded.delete();
        direct_access(64'h8004_3000, {corr_lines[1], 6'h0}, 1);
        direct_gap(300);
        direct_access(64'h8004_3000, {corr_lines[4], 6'h0}, 1);
        direct_gap(300);
      end
      1: direct_access(64'h8004_3000, {corr_lines[6], 6'h0}, 1);
      default: regs_corr_traffic(corr_lines, 2, 4);
    endcase
  endcase
  if (engine != EngSpatial) direct_gap(4);
endtask

// Replaces the table state behind the last requests
task automatic evicted_replace(input int engine, input logic [PaW-1:0] base,
                               input logic [LineW-1:0] corr_lines[$]);
  case (engine)
    // twelve PCs in the same stride set, with other tags
    EngStride:
    for (int k = 1; k <= 12; k++) begin
      direct_access(64'h8004_0000 + 64'(k << 7), base + 52'h20_0000 + PaW'(k) * 52'h1_0000, 1);
      direct_gap(3);
    end
    // one miss in each of 32 new regions takes every tracker
    EngStream:
    for (int k = 1; k <= 32; k++) begin
      direct_access(evicted_fresh_pc(), base + PaW'(k) * 52'h20_00C0 + 52'h1000, 1);
      direct_gap(3);
    end
    // 64 new regions end every generation
    EngSpatial:
    for (int k = 1; k <= 64; k++) begin
      direct_access(64'h8004_2000, base + 52'h40_0000 + PaW'(k) * 52'h1000, 1);
      direct_gap(2);
    end
    // Two lines that share both entries of a loop line, each followed by a new line. The loop
    // line holds way 0, the first alias takes way 1, and the second replaces the loop line,
    // whose stamp is the older. They sit in other L2 sets, so the filled lines of the loop stay.
    default:
    foreach (corr_lines[i])
      for (int k = 1; k <= 2; k++) begin
        direct_access(evicted_fresh_pc(), {corr_alias(corr_lines[i], k - 1), 6'h0}, 1);
        direct_gap(3);
        direct_access(evicted_fresh_pc(), base + 52'h60_0000 + PaW'(2 * i + k) * 52'h1_0040, 1);
        direct_gap(3);
      end
  endcase
endtask

task automatic evicted_engine(input int engine);
  logic [PaW-1:0] base = 52'h50_0000_0000 + PaW'(engine) * 52'h1_0000_0000;
  logic [LineW-1:0] corr_lines[$];
  logic [LineW-1:0] slow_lines[$], filled_lines[$];
  longint earlier[4];
  longint slow_total;

  reg_write(RegCtrl, regs_ctrl(1 << engine, 0));
  if (engine == EngCorr) reg_write(reg_eng_static(engine), row(1, 2, 1));
  else reg_write(reg_eng_static(engine), row(8, 4, 1));
  corr_spread_lines(LineW'('h2A5), '0, 40, corr_lines);

  // TRAIN, THEN LEAVE THE LAST REQUESTS SLOW
  l2.memory_latency = 60;
  evicted_train(engine, 0, base, corr_lines);
  wait_traffic_done();
  wait_cycles(300);
  l2.memory_latency = EvictedSlowLatency;
  evicted_train(engine, 1, base, corr_lines);
  wait_traffic_done();
  wait_cycles(40);

  // REPLACE THE ENTRY
  evicted_replace(engine, base, corr_lines);
  wait_traffic_done();
  wait_cycles(40);
  for (int kind = 0; kind < 4; kind++) earlier[kind] = regs_feedback_by[kind][engine];
  evicted_check_tokens($sformatf("%s, entry replaced", regs_engine_name(engine)));

  // USE AND EVICT
  foreach (regs_issue_source[line]) begin
    int index;
    if (regs_issue_source[line] != engine || regs_demanded.exists(line)) continue;
    index = l2.lookup(line);
    if (l2.mshrs.exists(line) && l2.is_held(line)) slow_lines.push_back(line);
    else if (index >= 0 && l2.tag_mark[index]) filled_lines.push_back(line);
  end
  if (slow_lines.size() == 0 || filled_lines.size() < 2) begin
    foreach (regs_issue_source[line])
    if (regs_issue_source[line] == engine && !regs_demanded.exists(line))
      $display(
          "%s: line %h issued in cycle %0d, L2 slot %0d, MSHR %0d",
          regs_engine_name(
              engine
          ),
          line,
          regs_issue_cycle[line],
          l2.lookup(
              line
          ),
          l2.mshrs.exists(
              line
          )
      );
    test_fail($sformatf(
              "%s: %0d slow and %0d filled unused lines, need 1 and 2",
              regs_engine_name(
                  engine
              ),
              slow_lines.size(),
              filled_lines.size()
              ));
  end
  direct_access(evicted_fresh_pc(), {slow_lines[0], 6'h0}, 1);
  direct_gap(3);
  direct_access(evicted_fresh_pc(), {filled_lines[0], 6'h0}, 1);
  direct_gap(3);
  for (int k = 1; k <= 17; k++) begin
    direct_access(evicted_fresh_pc(), {filled_lines[1] ^ LineW'(longint'(k) << 20), 6'h0}, 1);
    direct_gap(3);
  end
  wait_traffic_done();
  wait_cycles(40);
  evicted_check_tokens($sformatf("%s, after the late merge", regs_engine_name(engine)));
  slow_total = regs_outstanding;
  wait_idle(200_000);

  // LATER CANDIDATES
  l2.memory_latency = 60;
  evicted_train(engine, 2, base, corr_lines);
  wait_idle();

  $display(
      "figure: evicted_entry %s: %0d slow, %0d filled unused, feedback fill done %0d late %0d first use %0d evicted unused %0d",
      regs_engine_name(engine), slow_lines.size(), filled_lines.size(),
      regs_feedback_by[0][engine] - earlier[0], regs_feedback_by[1][engine] - earlier[1],
      regs_feedback_by[2][engine] - earlier[2], regs_feedback_by[3][engine] - earlier[3]);
  if (slow_total == 0)
    test_fail(
        $sformatf(
        "%s: no request waited for its fill done after the late merge", regs_engine_name(engine)));
  for (int kind = 0; kind < 4; kind++)
    if (regs_feedback_by[kind][engine] == earlier[kind])
      test_fail($sformatf("%s: no feedback of kind %0d", regs_engine_name(engine), kind));
endtask

task automatic test_evicted_entry();
  logic [31:0] value;
  regs_wait_sweep();
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs   = 1 << 20;
  set_exact(1);
  for (int engine = 0; engine < NumEngines; engine++) evicted_engine(engine);

  // usage counters by source against the port
  for (int engine = 0; engine < NumEngines; engine++) begin
    longint expected[4];
    expected[0] = regs_feedback_by[1][engine] + regs_feedback_by[2][engine];
    expected[1] = regs_feedback_by[1][engine];
    expected[2] = regs_feedback_by[3][engine];
    expected[3] = regs_issued_by[engine];
    reg_read(cnt_eng(engine, CntUseful), value);
    if (value != expected[0])
      test_fail($sformatf("%s useful %0d, port %0d", regs_engine_name(engine), value, expected[0]));
    reg_read(cnt_eng(engine, CntLate), value);
    if (value != expected[1])
      test_fail($sformatf("%s late %0d, port %0d", regs_engine_name(engine), value, expected[1]));
    reg_read(cnt_eng(engine, CntUseless), value);
    if (value != expected[2])
      test_fail($sformatf("%s useless %0d, port %0d", regs_engine_name(engine), value, expected[2]
                ));
    reg_read(cnt_eng(engine, CntIssued), value);
    if (value != expected[3])
      test_fail($sformatf("%s issued %0d, port %0d", regs_engine_name(engine), value, expected[3]));
  end
endtask
