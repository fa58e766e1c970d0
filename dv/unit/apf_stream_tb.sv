// Unit testbench of the stream engine and its burst FIFO.
module apf_stream_tb;
  import apf_pkg::*;

  localparam int unsigned Trackers = DefaultCfg.StreamTrackers;
  localparam int unsigned PopToCandidate = 4;

  typedef struct {
    logic [LineW-1:0] line;
    logic [LineW-1:0] trigger_line;
    logic             region_2m;
    logic [ConfW-1:0] conf;
    fill_e            fill;
    engine_e          source;
    int               cycle;
  } seen_t;

  // DUT
  logic clk;
  logic rst_n;
  logic intake_valid;
  obs_t intake;
  logic intake_ready;
  settings_t settings;
  cmd_t cmd;
  logic [1:0][NumEngines-1:0][LevelW-1:0] level;
  logic tick;
  logic cand_valid;
  cand_t cand;
  logic cand_ready;
  burst_events_t events;

  apf_stream #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .intake_valid_i(intake_valid),
      .intake_i      (intake),
      .intake_ready_o(intake_ready),
      .settings_i    (settings),
      .cmd_i         (cmd),
      .level_i       (level),
      .tick_i        (tick),
      .cand_valid_o  (cand_valid),
      .cand_o        (cand),
      .cand_ready_i  (cand_ready),
      .events_o      (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  seen_t seen[$];
  int drops;
  int age_outs;
  bit generation;

  assign tick = (cycle % TickCycles) == 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_valid && cand_ready) begin
        seen.push_back('{cand.line, cand.trigger_line, cand.region_2m, cand.conf, cand.fill,
                       cand.source, cycle});
      end
      drops += int'(events.burst_drop);
      age_outs += int'(events.burst_age_out);
    end
    cycle <= cycle + 1;
  end

  // SCOREBOARD
  // Trackers kept with absolute lines as the stream rules are written. Each burst of the model is
  // compared with the burst that the engine pushes into its burst FIFO.
  typedef struct {
    bit              valid;
    bit              region_2m;
    longint          region;
    longint          last;
    longint          head;
    longint          dir;
    int              conf;
    bit              active;
    longint unsigned used;
  } model_tracker_t;

  typedef struct {
    longint first;
    bit     down;
    int     count;
    int     conf;
    fill_e  fill;
    longint trigger;
    bit     region_2m;
  } model_burst_t;

  model_tracker_t model[Trackers];
  model_burst_t expected[$];
  longint unsigned model_clock;
  int model_sample;
  int compared;
  int mismatches;

  function automatic void model_reset();
    foreach (model[i]) model[i] = '{default: 0};
    expected.delete();
    model_clock  = 0;
    model_sample = 0;
  endfunction

  function automatic longint smallest(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic void model_trigger(input int t, input longint line, input level_row_t row,
                                        input bit sampled);
    int shift;
    longint first;
    longint final_line;
    longint room;
    longint ahead;
    longint count;
    bit pass;
    shift = model[t].region_2m ? 15 : 6;
    first = model[t].region << shift;
    final_line = first + (longint'(1) << shift) - 1;
    room = (model[t].dir > 0) ? final_line - model[t].head : model[t].head - first;
    ahead = (model[t].head - model[t].last) * model[t].dir;
    count = smallest(smallest(longint'(row.degree), longint'(row.distance) - ahead), room);
    if (count <= 0) return;
    if (sampled) begin
      pass = model_sample == 0;
      model_sample = (model_sample + 1) & ((1 << settings.level0_shift) - 1);
      if (!pass) return;
    end
    expected.push_back(
        '{first: model[t].head + model[t].dir, down: model[t].dir < 0, count: int'(count),
        conf: model[t].conf,
        fill: (row.l2_fill && (model[t].conf >= settings.l2_fill_threshold)) ? FillL2 : FillLlc,
        trigger: line, region_2m: model[t].region_2m});
    model[t].head += count * model[t].dir;
  endfunction

  function automatic void model_access(input obs_t access);
    bit region_2m;
    int shift;
    longint line;
    longint region;
    longint step;
    int found;
    int victim;
    bit changed;
    logic [LevelW-1:0] level_now;
    level_row_t row;
    bit adaptive;
    region_2m = settings.region_2m && access.large_page;
    shift = region_2m ? 15 : 6;
    line = longint'(line_of(access.addr));
    region = line >> shift;
    adaptive = settings.engine[EngStream].adaptive;
    level_now = level[access.gen][EngStream];
    row = !adaptive ? settings.engine[EngStream].static_row
        : settings.engine[EngStream].rows[(level_now > 4) ? 4 : level_now];

    found = -1;
    for (int t = 0; t < Trackers && found < 0; t++) begin
      if (model[t].valid && (model[t].region_2m == region_2m) && (model[t].region == region)) begin
        step = line - model[t].last;
        if (((step < 0) ? -step : step) <= longint'(settings.stream_window)) found = t;
        else if (model[t].active && (step * model[t].dir > 0)
                 && ((model[t].head - line) * model[t].dir >= 0))
          found = t;
      end
    end

    if (found < 0) begin
      victim = 0;
      for (int t = Trackers - 1; t >= 0; t--) if (!model[t].valid) victim = t;
      if (model[victim].valid) begin
        for (int t = 0; t < Trackers; t++) if (model[t].used < model[victim].used) victim = t;
      end
      model[victim] = '{
          valid: 1'b1,
          region_2m: region_2m,
          region: region,
          last: line,
          head: line,
          dir: 0,
          conf: 0,
          active: 1'b0,
          used: ++model_clock
      };
      return;
    end

    model[found].used = ++model_clock;
    step = line - model[found].last;
    changed = (step != 0) && (step * model[found].dir >= 0);
    if (changed && (model[found].dir == 0)) begin
      model[found].dir  = (step > 0) ? 1 : -1;
      model[found].last = line;
      model[found].head = line;
      model[found].conf = 1;
    end else if (changed) begin
      if (model[found].conf < 3) model[found].conf++;
      model[found].last = line;
      if ((line - model[found].head) * model[found].dir > 0) model[found].head = line;
    end
    if (model[found].conf >= settings.stream_confirmations) model[found].active = 1'b1;
    if (model[found].active && changed) begin
      model_trigger(found, line, row, adaptive && (level_now == 0));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.push_q) begin
        model_burst_t want;
        bit ok;
        ok = expected.size() != 0;
        if (ok) begin
          want = expected.pop_front();
          ok   = line_of(dut.burst.addr) == LineW'(want.first);
          ok   = ok && (dut.burst.step == (want.down ? -StrideW'(64) : StrideW'(64)));
          ok   = ok && (int'(dut.burst.count) == want.count) && (int'(dut.burst.conf) == want.conf);
          ok   = ok && (dut.burst.fill == want.fill) && (dut.burst.region_2m == want.region_2m);
          ok   = ok && (dut.burst.trigger_line == LineW'(want.trigger));
          ok   = ok && (dut.burst.source == EngStream);
        end
        compared++;
        if (!ok) begin
          mismatches++;
          if (mismatches <= 10) begin
            $display("  burst mismatch in cycle %0d: first %h count %0d, model first %h count %0d",
                     cycle, line_of(dut.burst.addr), dut.burst.count, want.first, want.count);
          end
        end
      end
      if (intake_valid && settings.engine[EngStream].enable) model_access(intake);
    end
  end

  // HELPERS
  function automatic settings_t reset_settings();
    settings_t result;
    result = '0;
    for (int e = 0; e < NumEngines; e++) begin
      result.engine[e].adaptive = 1'b1;
      result.engine[e].static_row = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[0] = '{distance: 4, degree: 1, l2_fill: 1'b1};
      result.engine[e].rows[1] = '{distance: 8, degree: 2, l2_fill: 1'b1};
      result.engine[e].rows[2] = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[3] = '{distance: 32, degree: 6, l2_fill: 1'b1};
      result.engine[e].rows[4] = '{distance: 64, degree: 8, l2_fill: 1'b1};
    end
    result.engine[EngStream].enable = 1'b1;
    result.region_2m = 1'b1;
    result.cap = 48;
    result.l2_fill_threshold = 1;
    result.llc_sample = 4;
    result.age_limit = 32;
    result.inflight_timeout = 256;
    result.epoch_length = 4096;
    result.level0_shift = 3;
    result.stride_conf_threshold = 1;
    result.stream_window = 8;
    result.stream_confirmations = 2;
    return result;
  endfunction

  function automatic void set_level(input bit gen, input logic [LevelW-1:0] value);
    for (int e = 0; e < NumEngines; e++) level[gen][e] = value;
  endfunction

  // One access in the next cycle, then the given number of empty cycles. Returns the pop cycle.
  task automatic feed(input logic [LineW-1:0] line, input int gap = 10, input bit large_page = 1'b1,
                      output int when);
    @(negedge clk);
    intake_valid = 1'b1;
    intake = '0;
    intake.valid = 1'b1;
    intake.pc = 64'h1000;
    intake.addr = {line, {LineOffW{1'b0}}};
    intake.kind = AccMiss;
    intake.large_page = large_page;
    intake.gen = generation;
    when = cycle;
    repeat (gap) begin
      @(negedge clk);
      intake_valid = 1'b0;
      intake = '0;
    end
  endtask

  task automatic one(input logic [LineW-1:0] line, input int gap = 10, input bit large_page = 1'b1);
    int when;
    feed(line, gap, large_page, when);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      intake_valid = 1'b0;
      intake = '0;
    end
  endtask

  task automatic start(input string name);
    $display("apf_stream_tb: %s", name);
    rst_n = 1'b0;
    settings = reset_settings();
    set_level(1'b0, 3'd2);
    set_level(1'b1, 3'd2);
    generation = 1'b0;
    cmd = '0;
    cand_ready = 1'b1;
    intake_valid = 1'b0;
    intake = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen.delete();
    drops = 0;
    age_outs = 0;
    model_reset();
  endtask

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("apf_stream_tb: FAIL %s", name);
    end
  endtask

  // Compares the candidates seen since the last call with the given lines and confidences.
  task automatic expect_lines(input string name, input logic [LineW-1:0] lines[$],
                              input int confs[$] = {});
    bit ok;
    idle(60);
    ok = seen.size() == lines.size();
    foreach (lines[i]) begin
      if (ok && (seen[i].line != lines[i])) ok = 1'b0;
      if (ok && (confs.size() != 0) && (int'(seen[i].conf) != confs[i])) ok = 1'b0;
      if (ok && (seen[i].source != EngStream)) ok = 1'b0;
      if (ok && (seen[i].fill != ((int'(seen[i].conf) >= settings.l2_fill_threshold)
                                  ? FillL2 : FillLlc)))
        ok = 1'b0;
    end
    if (!ok) begin
      $display("  expected %0d lines, saw %0d", lines.size(), seen.size());
      foreach (lines[i])
      $display("  expected %h conf %0d", lines[i], (confs.size() != 0) ? confs[i] : -1);
      foreach (seen[i]) $display("  saw      %h conf %0d", seen[i].line, seen[i].conf);
    end
    check(name, ok);
  endtask

  // Lines from first to final_line, one line apart, in either direction
  function automatic void run(inout logic [LineW-1:0] lines[$], input logic [LineW-1:0] first,
                              input logic [LineW-1:0] final_line);
    if (final_line >= first) begin
      for (logic [LineW-1:0] l = first; l <= final_line; l++) lines.push_back(l);
    end else begin
      for (logic [LineW-1:0] l = first; l >= final_line; l--) lines.push_back(l);
    end
  endfunction

  function automatic void repeat_conf(inout int confs[$], input int conf, input int count);
    repeat (count) confs.push_back(conf);
  endfunction

  // TESTS
  initial begin
    logic [LineW-1:0] base;
    logic [LineW-1:0] second;
    logic [LineW-1:0] lines[$];
    int confs[$];
    int when;
    int trigger_when;
    int seed;
    int region;
    int offset;
    logic [LineW-1:0] cursor[40];
    bit heading[40];

    passed = 0;
    failed = 0;
    compared = 0;
    mismatches = 0;
    cycle = 0;
    generation = 1'b0;

    // B, B+1 set the direction, B+2 is the second confirmation and issues B+3 .. B+6. Each later
    // access moves last by one, so the burst is min(4, 16 - ahead) until the head is 16 ahead.
    start("ascending stream");
    base = 46'h100_0100;
    for (int j = 0; j < 10; j++) begin
      feed(base + LineW'(j), 10, 1'b1, when);
      if (j == 2) trigger_when = when;
    end
    lines.delete();
    confs.delete();
    run(lines, base + 3, base + 25);
    repeat_conf(confs, 2, 4);
    repeat_conf(confs, 3, 19);
    expect_lines("ascending lines", lines, confs);
    check("ascending latency",
          (seen.size() != 0) && (seen[0].cycle == trigger_when + PopToCandidate));
    check("ascending region and trigger",
          (seen.size() != 0) && seen[0].region_2m && (seen[0].trigger_line == base + 2));

    start("descending stream");
    base = 46'h100_0400;
    for (int j = 0; j < 10; j++) one(base - LineW'(j));
    lines.delete();
    run(lines, base - 3, base - 25);
    expect_lines("descending lines", lines, confs);

    // A 4 KiB page with the stream starting 20 lines in. The room term cuts the bursts at
    // P+2 .. P+5, then P+1 and P+0, and nothing follows.
    start("descending to the region start");
    base = 46'h200_0000;
    for (int j = 20; j >= 10; j--) one(base + LineW'(j), 10, 1'b0);
    lines.delete();
    confs.delete();
    run(lines, base + 17, base + 0);
    repeat_conf(confs, 2, 4);
    repeat_conf(confs, 3, 14);
    expect_lines("descending stops at the page start", lines, confs);
    check("page region on the candidates", (seen.size() != 0) && !seen[0].region_2m);

    // The same at both ends of a 2 MiB region: bursts of 4, 4 and 2 reach the edge.
    start("descending to a 2 MiB region start");
    base = 46'h240_0000;
    for (int j = 12; j >= 5; j--) one(base + LineW'(j));
    lines.delete();
    run(lines, base + 9, base + 0);
    expect_lines("descending stops at the 2 MiB start", lines);

    start("ascending to a 2 MiB region end");
    base = 46'h240_7FFF;
    for (int j = 12; j >= 5; j--) one(base - LineW'(j));
    lines.delete();
    run(lines, base - 9, base - 0);
    expect_lines("ascending stops at the 2 MiB end", lines);

    // W away matches and confirms, W+1 away allocates a second tracker.
    start("window edges");
    base = 46'h300_0100;
    one(base);
    one(base + 8);
    one(base + 9);
    second = 46'h308_0100;
    one(second);
    one(second + 9);
    one(second + 10);
    one(second + 11);
    lines.delete();
    run(lines, base + 10, base + 13);
    run(lines, second + 12, second + 15);
    expect_lines("window edges ascending", lines);

    start("window edges descending");
    base = 46'h310_0100;
    one(base);
    one(base - 8);
    one(base - 9);
    second = 46'h318_0100;
    one(second);
    one(second - 9);
    one(second - 10);
    one(second - 11);
    lines.delete();
    run(lines, base - 10, base - 13);
    run(lines, second - 12, second - 15);
    expect_lines("window edges descending", lines);

    // 32 pages take trackers 0 .. 31 in order. Touching tracker 0 leaves tracker 1 as the least
    // recently used, and each new page then takes the oldest one.
    start("LRU replacement");
    base = 46'h400_0000;
    for (int k = 0; k < Trackers; k++) begin
      one(base + LineW'(64 * k), 0, 1'b0);
      one(base + LineW'(64 * k + 1), 0, 1'b0);
    end
    one(base + 1, 0, 1'b0);  // tracker 0 to most recent
    one(base + LineW'(64 * Trackers), 0, 1'b0);  // new page into tracker 1
    one(base + LineW'(64 * 1 + 2), 0, 1'b0);  // page 1 lost, takes tracker 2
    one(base + LineW'(64 * 0 + 2), 8, 1'b0);  // tracker 0 triggers
    one(base + LineW'(64 * 2 + 2), 0, 1'b0);  // page 2 lost, takes tracker 3
    one(base + LineW'(64 * 3 + 2), 0, 1'b0);  // page 3 lost, takes tracker 4
    one(base + LineW'(64 * 5 + 2), 8, 1'b0);  // tracker 5 triggers
    one(base + LineW'(64 * 31 + 2), 8, 1'b0);  // tracker 31 triggers
    one(base + LineW'(64 * 4 + 2), 0, 1'b0);  // page 4 lost
    one(base + LineW'(64 * 1 + 3), 8, 1'b0);  // page 1 again, direction only
    lines.delete();
    run(lines, base + 3, base + 6);
    run(lines, base + 64 * 5 + 3, base + 64 * 5 + 6);
    run(lines, base + 64 * 31 + 3, base + 64 * 31 + 6);
    expect_lines("LRU survivors trigger", lines);

    // Head 8, 15, 22, ... 64 lines ahead, then one line an access.
    start("distance 64, degree 8");
    settings.engine[EngStream].adaptive = 1'b0;
    settings.engine[EngStream].static_row = '{distance: 64, degree: 8, l2_fill: 1'b1};
    base = 46'h500_0100;
    for (int j = 0; j <= 14; j++) one(base + LineW'(j), 12);
    lines.delete();
    confs.delete();
    run(lines, base + 3, base + 78);
    repeat_conf(confs, 2, 8);
    repeat_conf(confs, 3, 68);
    expect_lines("distance 64 lines", lines, confs);

    // Back to back on one tracker, so every access sees the previous access's update.
    start("distance 1, degree 1, back to back");
    settings.engine[EngStream].adaptive = 1'b0;
    settings.engine[EngStream].static_row = '{distance: 1, degree: 1, l2_fill: 1'b1};
    base = 46'h600_0100;
    for (int j = 0; j < 12; j++) one(base + LineW'(j), 0);
    lines.delete();
    run(lines, base + 3, base + 12);
    expect_lines("distance 1 lines", lines);

    start("distance 1, degree 1, descending back to back");
    settings.engine[EngStream].adaptive = 1'b0;
    settings.engine[EngStream].static_row = '{distance: 1, degree: 1, l2_fill: 1'b1};
    base = 46'h600_0400;
    for (int j = 0; j < 12; j++) one(base - LineW'(j), 0);
    lines.delete();
    run(lines, base - 3, base - 12);
    expect_lines("distance 1 descending lines", lines);

    // Two streams 3,840 lines apart in one 2 MiB region, alternating. The candidate port is held
    // low while four bursts wait, which the FIFO holds without a drop.
    start("two streams in one 2 MiB region");
    base   = 46'h700_0100;
    second = 46'h700_1000;
    for (int j = 0; j < 3; j++) begin
      one(base + LineW'(j));
      one(second + LineW'(j));
    end
    cand_ready = 1'b0;
    for (int j = 3; j < 5; j++) begin
      one(base + LineW'(j), 2);
      one(second + LineW'(j), 2);
    end
    idle(20);
    check("nothing taken during the stall", (seen.size() == 8) && cand_valid);
    cand_ready = 1'b1;
    lines.delete();
    run(lines, base + 3, base + 6);
    run(lines, second + 3, second + 6);
    run(lines, base + 7, base + 10);
    run(lines, second + 7, second + 10);
    run(lines, base + 11, base + 14);
    run(lines, second + 11, second + 14);
    expect_lines("two trackers in one region", lines);
    check("no drop with four bursts waiting", drops == 0);

    // B+10 is W past last and past the head, so the head moves to it. B+26 is past the window
    // but inside the head span. B+35 is past both and allocates tracker 1, and B+27 in the next
    // cycle matches trackers 0 and 1, and tracker 0 wins.
    start("demand passes the head");
    base = 46'h800_0100;
    for (int j = 0; j < 3; j++) one(base + LineW'(j));
    one(base + 10);
    for (int j = 11; j <= 14; j++) one(base + LineW'(j));
    one(base + 26);
    one(base + 35, 0);
    one(base + 27);
    lines.delete();
    confs.delete();
    run(lines, base + 3, base + 6);
    run(lines, base + 11, base + 38);
    repeat_conf(confs, 2, 4);
    repeat_conf(confs, 3, 28);
    expect_lines("head moves", lines, confs);

    // B+6 follows B+3 in the next cycle. It is three lines on with a window of 2, so it matches
    // only through the head span that B+3 has just extended to B+10.
    start("head span forwarded back to back");
    settings.stream_window = 2;
    base = 46'h880_0100;
    for (int j = 0; j < 3; j++) one(base + LineW'(j));
    one(base + 3, 0);
    one(base + 6);
    lines.delete();
    run(lines, base + 3, base + 14);
    expect_lines("span after a back-to-back update", lines);

    // Lowering the confirmations activates a tracker on a repeated line, which moves nothing.
    // Restored to 3, the next line is only the second confirmation and still triggers.
    start("activation without a move");
    settings.stream_confirmations = 3;
    base = 46'h890_0100;
    one(base);
    one(base + 1);
    settings.stream_confirmations = 1;
    one(base + 1);
    settings.stream_confirmations = 3;
    one(base + 2);
    lines.delete();
    run(lines, base + 3, base + 6);
    expect_lines("active from a repeated line", lines, '{2, 2, 2, 2});

    // An access through a 4 KiB mapping starts its own tracker next to a 2 MiB one.
    start("4 KiB access beside a 2 MiB tracker");
    base = 46'h900_0100;
    one(base, 10, 1'b1);
    one(base + 1, 10, 1'b1);
    one(base + 2, 10, 1'b0);
    one(base + 3, 10, 1'b1);
    one(base + 4, 10, 1'b0);
    one(base + 5, 10, 1'b0);
    lines.delete();
    run(lines, base + 4, base + 7);
    run(lines, base + 6, base + 9);
    expect_lines("2 MiB and 4 KiB trackers", lines);
    check("region sizes of the two bursts",
          (seen.size() == 8) && seen[0].region_2m && !seen[4].region_2m);

    // Row 0 is distance 4, degree 1. With shift 3 the triggers at B+2, B+10 and B+18 pass. The
    // access carries generation 1, which is the one at level 0.
    start("level-0 sampling");
    set_level(1'b0, 3'd2);
    set_level(1'b1, 3'd0);
    generation = 1'b1;
    base = 46'hA00_0100;
    for (int j = 0; j < 20; j++) one(base + LineW'(j), 3);
    lines.delete();
    lines = '{base + 3, base + 11, base + 19};
    expect_lines("sampled lines", lines, '{2, 3, 3});

    start("level-0 sampling with shift 0");
    settings.level0_shift = 0;
    set_level(1'b0, 3'd0);
    base = 46'hA00_0400;
    for (int j = 0; j < 6; j++) one(base + LineW'(j), 3);
    lines.delete();
    run(lines, base + 3, base + 6);
    expect_lines("every trigger at shift 0", lines);

    // Six bursts against four slots with the port stalled: two are dropped and counted, and
    // the head still moved past their lines.
    start("burst drops");
    base = 46'hB00_0100;
    cand_ready = 1'b0;
    for (int j = 0; j < 8; j++) one(base + LineW'(j), 2);
    idle(10);
    cand_ready = 1'b1;
    lines.delete();
    run(lines, base + 3, base + 18);
    expect_lines("four bursts delivered", lines);
    check("two burst drops", (drops == 2) && (age_outs == 0));
    seen.delete();
    one(base + 8);
    lines.delete();
    lines = '{base + 24};
    expect_lines("head kept past the dropped bursts", lines);

    // Flush empties the FIFO and keeps the tracker, whose head is already at B+6.
    start("flush");
    base = 46'hC00_0100;
    cand_ready = 1'b0;
    for (int j = 0; j < 3; j++) one(base + LineW'(j), 2);
    idle(4);
    @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush  = 1'b0;
    cand_ready = 1'b1;
    one(base + 3);
    lines.delete();
    run(lines, base + 7, base + 10);
    expect_lines("flush keeps the tracker", lines);
    check("flush counts nothing", (drops == 0) && (age_outs == 0));

    // Disabling empties the FIFO. An access that leaves the intake FIFO while the engine is
    // disabled does not train, so B+4 is two lines past last.
    start("disable");
    base = 46'hD00_0100;
    cand_ready = 1'b0;
    for (int j = 0; j < 3; j++) one(base + LineW'(j), 2);
    idle(4);
    @(negedge clk);
    settings.engine[EngStream].enable = 1'b0;
    one(base + 3, 2);
    settings.engine[EngStream].enable = 1'b1;
    cand_ready = 1'b1;
    one(base + 4);
    lines.delete();
    run(lines, base + 7, base + 10);
    expect_lines("disable empties the FIFO and skips training", lines);
    check("disable counts nothing", (drops == 0) && (age_outs == 0));

    check("intake always ready", intake_ready);

    // Random traffic over 40 cursors in three 2 MiB regions, with random settings, gaps, stalls
    // and flushes. No lines are predicted here. The engine's assertions check the forwarding
    // against the trackers as they are, the LRU order, the tracker fields and the bursts.
    start("random traffic");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("apf_stream_tb: seed %0d", seed);
    void'($urandom(seed));
    for (int c = 0; c < 40; c++) begin
      region = int'($urandom % 3);
      offset = int'($urandom % 32768);
      cursor[c] = 46'hE00_0000 + LineW'(region * 32768 + offset);
      heading[c] = ($urandom % 2) == 0;
    end
    for (int n = 0, c = 0; n < 4000; n++) begin
      int gap;
      int jump;
      int step;
      if ($urandom % 64 == 0) begin
        settings.stream_window = DistW'(1 + $urandom % 64);
        settings.stream_confirmations = ConfW'(1 + $urandom % 3);
        settings.engine[EngStream].adaptive = ($urandom % 2) == 0;
        settings.engine[EngStream].static_row.distance = DistW'(1 + $urandom % 64);
        settings.engine[EngStream].static_row.degree = DegW'(1 + $urandom % 8);
        settings.level0_shift = SampleShiftW'($urandom % 4);
        settings.region_2m = ($urandom % 4) != 0;
        set_level(1'b0, LevelW'($urandom % 5));
        set_level(1'b1, LevelW'($urandom % 5));
      end
      cand_ready = ($urandom % 8) != 0;
      cmd.flush  = ($urandom % 256) == 0;
      generation = ($urandom % 2) == 0;
      if ($urandom % 2 == 0) c = int'($urandom % 40);
      jump = int'($urandom % 256) - 128;
      step = int'(1 + $urandom % 3);
      if ($urandom % 16 == 0) cursor[c] = cursor[c] + LineW'(jump);
      else if (heading[c]) cursor[c] = cursor[c] + LineW'(step);
      else cursor[c] = cursor[c] - LineW'(step);
      gap = ($urandom % 4 == 0) ? int'(1 + $urandom % 3) : 0;
      one(cursor[c], gap, ($urandom % 8) != 0);
      cmd.flush = 1'b0;
    end
    cand_ready = 1'b1;
    idle(100);
    $display("apf_stream_tb: random traffic gave %0d candidates, %0d burst drops", seen.size(),
             drops);
    check("random traffic gives candidates", seen.size() != 0);
    check("every burst equals the scoreboard's",
          (mismatches == 0) && (compared != 0) && (expected.size() == 0));
    $display("apf_stream_tb: %0d bursts compared with the scoreboard over all tests", compared);

    $display("apf_stream_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_stream_tb: failures");
    $finish;
  end

endmodule
