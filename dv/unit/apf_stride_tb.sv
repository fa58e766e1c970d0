// Unit testbench of the stride engine and its burst FIFO.
module apf_stride_tb;
  import apf_pkg::*;

  localparam int unsigned FilterEntries = DefaultCfg.FilterEntries;

  typedef struct {
    bit             valid;
    logic [PcW-1:0] pc;
    logic [PaW-1:0] addr;
    bit             large_page;
  } access_t;

  typedef struct {
    logic [LineW-1:0] line;
    logic [ConfW-1:0] conf;
    fill_e            fill;
    int               cycle;
  } seen_t;

  // DUT
  logic clk;
  logic rst_n;
  obs_t [NumLanes-1:0] lanes_s0;
  obs_t [NumLanes-1:0] obs_s1;
  settings_t settings;
  cmd_t cmd;
  logic [1:0][NumEngines-1:0][LevelW-1:0] level;
  logic tick;
  logic cand_valid;
  cand_t cand;
  logic cand_ready;
  burst_events_t events;
  logic [NumLanes-1:0] covered;

  apf_stride #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lanes_s0_i  (lanes_s0),
      .obs_s1_i    (obs_s1),
      .settings_i  (settings),
      .cmd_i       (cmd),
      .level_i     (level),
      .tick_i      (tick),
      .cand_valid_o(cand_valid),
      .cand_o      (cand),
      .cand_ready_i(cand_ready),
      .events_o    (events),
      .covered_o   (covered)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  seen_t seen[$];
  int drops;
  int marks[$];  // cycle * NumLanes + lane of every covered mark
  int age_outs;
  logic [LineW-1:0] recent[$];  // recent-line filter of the front end
  bit filter_off;
  access_t pending[NumLanes];

  assign tick = (cycle % TickCycles) == 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_valid && cand_ready) seen.push_back('{cand.line, cand.conf, cand.fill, cycle});
      drops += int'(events.burst_drop);
      age_outs += int'(events.burst_age_out);
      for (int l = 0; l < NumLanes; l++) begin
        if (covered[l]) marks.push_back(cycle * NumLanes + l);
      end
    end
    cycle <= cycle + 1;
  end

  // HELPERS
  function automatic access_t at(input logic [PcW-1:0] pc, input logic [PaW-1:0] addr,
                                 input bit large_page = 1'b0);
    return '{valid: 1'b1, pc: pc, addr: addr, large_page: large_page};
  endfunction

  function automatic access_t none();
    return '{valid: 1'b0, pc: '0, addr: '0, large_page: 1'b0};
  endfunction

  function automatic obs_t to_obs(input access_t access);
    obs_t result;
    result = '0;
    result.valid = access.valid;
    result.pc = access.pc;
    result.addr = access.addr;
    result.kind = AccMiss;
    result.large_page = access.large_page;
    result.gen = 1'b0;
    return result;
  endfunction

  function automatic bit survives(input logic [LineW-1:0] line);
    foreach (recent[i]) if (recent[i] == line) return 1'b0;
    recent.push_back(line);
    if (recent.size() > FilterEntries) void'(recent.pop_front());
    return 1'b1;
  endfunction

  function automatic settings_t reset_settings();
    settings_t result;
    result = '0;
    for (int e = 0; e < NumEngines; e++) begin
      result.engine[e].static_row = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[0] = '{distance: 4, degree: 1, l2_fill: 1'b1};
      result.engine[e].rows[1] = '{distance: 8, degree: 2, l2_fill: 1'b1};
      result.engine[e].rows[2] = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[3] = '{distance: 32, degree: 6, l2_fill: 1'b1};
      result.engine[e].rows[4] = '{distance: 64, degree: 8, l2_fill: 1'b1};
    end
    result.engine[EngStride].enable = 1'b1;
    result.region_2m = 1'b1;
    result.cap = 48;
    result.l2_fill_threshold = 1;
    result.llc_sample = 4;
    result.age_limit = 32;
    result.inflight_timeout = 256;
    result.epoch_length = 4096;
    result.level0_shift = 3;
    result.stride_conf_threshold = 1;
    return result;
  endfunction

  function automatic void set_level(input logic [LevelW-1:0] value);
    for (int g = 0; g < 2; g++) begin
      for (int e = 0; e < NumEngines; e++) level[g][e] = value;
    end
  endfunction

  // One cycle: the given accesses on the port lanes, last cycle's survivors on the training lanes.
  // Returns the cycle in which the accesses sit on the port lanes.
  task automatic drive(input access_t lane0, input access_t lane1, output int when);
    @(negedge clk);
    for (int l = 0; l < NumLanes; l++) begin
      obs_s1[l] = to_obs(pending[l]);
      obs_s1[l].valid = pending[l].valid && (filter_off || survives(line_of(pending[l].addr)));
    end
    lanes_s0[0] = to_obs(lane0);
    lanes_s0[1] = to_obs(lane1);
    pending[0] = lane0;
    pending[1] = lane1;
    when = cycle;
  endtask

  task automatic one(input access_t lane0, input access_t lane1 = none());
    int when;
    drive(lane0, lane1, when);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) one(none(), none());
  endtask

  task automatic start(input string name);
    $display("apf_stride_tb: %s", name);
    rst_n = 1'b0;
    settings = reset_settings();
    set_level(3'd2);
    cmd = '0;
    cand_ready = 1'b1;
    filter_off = 1'b0;
    recent.delete();
    pending[0] = none();
    pending[1] = none();
    lanes_s0 = '0;
    obs_s1 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen.delete();
    marks.delete();
    drops = 0;
    age_outs = 0;
  endtask

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("apf_stride_tb: FAIL %s", name);
    end
  endtask

  // Compares the candidates seen since the last call with lines base + offset.
  task automatic expect_lines(input string name, input logic [LineW-1:0] base,
                              input int offsets[$]);
    bit ok;
    idle(40);
    ok = seen.size() == offsets.size();
    foreach (offsets[i]) begin
      if (ok && (seen[i].line != base + LineW'(offsets[i]))) ok = 1'b0;
    end
    if (!ok) begin
      $display("  expected %0d lines, saw %0d", offsets.size(), seen.size());
      foreach (offsets[i]) $display("  expected %h", base + LineW'(offsets[i]));
      foreach (seen[i]) $display("  saw      %h conf %0d", seen[i].line, seen[i].conf);
    end
    check(name, ok);
  endtask

  task automatic expect_latency(input string name, input int when, input int first);
    bit ok;
    ok = (seen.size() > first) && (seen[first].cycle == when + 3);
    if (!ok && (seen.size() > first)) begin
      $display("  access in cycle %0d, candidate in cycle %0d", when, seen[first].cycle);
    end
    check(name, ok);
  endtask

  // Compares the covered marks seen since the last call with the accesses that should have set
  // them, given by their port cycle and lane. A mark is due two cycles after the port cycle.
  task automatic expect_marks(input string name, input int due[$]);
    bit ok;
    idle(4);
    ok = marks.size() == due.size();
    foreach (due[i]) begin
      if (ok && (marks[i] != (due[i] / NumLanes + 2) * NumLanes + due[i] % NumLanes)) ok = 1'b0;
    end
    if (!ok) begin
      foreach (due[i])
      $display("  expected access %0d lane %0d", due[i] / NumLanes, due[i] % NumLanes);
      foreach (marks[i])
      $display("  mark in cycle %0d lane %0d", marks[i] / NumLanes, marks[i] % NumLanes);
    end
    check(name, ok);
    marks.delete();
  endtask

  task automatic expect_confs(input string name, input int confs[$]);
    bit ok;
    ok = seen.size() == confs.size();
    foreach (confs[i]) begin
      if (ok && (int'(seen[i].conf) != confs[i])) ok = 1'b0;
    end
    check(name, ok);
  endtask

  // TESTS
  initial begin
    logic [PaW-1:0] base;
    logic [PcW-1:0] pc;
    int when;
    int offsets[$];
    int confs[$];

    passed = 0;
    failed = 0;
    cycle  = 0;

    // A, A+s, A+2s with s = 256: the third access triggers degree 4 at k = 1..4.
    start("three accesses on lane 0");
    pc   = 64'h1000;
    base = 52'h10_0000;
    one(at(pc, base));
    one(at(pc, base + 256));
    drive(at(pc, base + 512), none(), when);
    expect_lines("first trigger lines", line_of(base), '{12, 16, 20, 24});
    expect_latency("first trigger latency on lane 0", when, 0);
    check("first trigger conf and fill", seen[0].conf == 1 && seen[0].fill == FillL2);
    seen.delete();

    // The same on lane 1, with an L2-fill threshold above the confidence.
    start("three accesses on lane 1");
    settings.l2_fill_threshold = 2;
    one(none(), at(pc, base));
    one(none(), at(pc, base + 256));
    drive(none(), at(pc, base + 512), when);
    expect_lines("lane 1 trigger lines", line_of(base), '{12, 16, 20, 24});
    expect_latency("first trigger latency on lane 1", when, 0);
    check("lane 1 fill below the threshold", seen[0].fill == FillLlc);
    seen.delete();

    // Alternating deltas (+768, -256) over distinct lines never confirm.
    start("alternating sign");
    base = 52'h11_0000;
    for (int i = 0; i < 12; i++) one(at(pc, base + PaW'((i % 2) * 768 + 512 * (i / 2))));
    expect_lines("alternating deltas", line_of(base), '{});

    // Pure +s, -s with the filter off.
    start("alternating sign without the filter");
    filter_off = 1'b1;
    for (int i = 0; i < 12; i++) one(at(pc, base + PaW'((i % 2) * 256)));
    expect_lines("plus and minus one stride", line_of(base), '{});

    // 96-byte struct stride: lines 0, 1, 3, 4, 6, ... confirm in bytes.
    start("96-byte stride");
    base = 52'h20_0000;
    for (int i = 0; i < 8; i++) begin
      one(at(pc, base + 96 * i));
      one(none());
    end
    expect_lines("96-byte stride lines", line_of(base),
                 '{4, 6, 7, 9, 10, 12, 13, 15, 16, 18, 19, 21, 22, 24, 25, 27, 28, 30, 31, 33, 34});

    // 24-byte stride behind the filter: the engine sees 0, 72, 144, 192, 264, 336, 384, 456, 528.
    start("24-byte stride");
    base = 52'h30_0000;
    for (int i = 0; i < 24; i++) one(at(pc, base + 24 * i));
    offsets = '{
        3,
        4,
        5,
        6,
        5,
        6,
        7,
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        18,
        19,
        20,
        21,
        22,
        23,
        24
    };
    confs = '{1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3};
    expect_lines("24-byte stride lines", line_of(base), offsets);
    expect_confs("24-byte stride confidence", confs);

    // Two lanes on one PC: lane 1 continues lane 0's burst in the same cycle.
    start("two lanes on one PC");
    pc   = 64'h2000;
    base = 52'h40_0000;
    one(at(pc, base), at(pc, base + 128));
    one(none());
    drive(at(pc, base + 256), at(pc, base + 384), when);
    one(at(pc, base + 512), at(pc, base + 640));
    idle(10);
    one(at(pc, base + 768));
    expect_lines("paired lanes lines", line_of(base),
                 '{6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30, 32, 34, 36, 38, 40, 42, 44});
    expect_latency("paired lanes latency", when, 0);

    // Lane 0 at the distance issues nothing, lane 1 takes lane 0's first address.
    start("lane 1 after a silent lane 0");
    pc   = 64'h2400;
    base = 52'h50_0000;
    for (int i = 0; i < 8; i++) begin
      one(at(pc, base + 128 * i));
      one(none());
    end
    expect_lines(
        "run up to distance 16", line_of(base),
        '{6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30, 32, 34, 36, 38, 40, 42, 44, 46});
    seen.delete();
    settings.engine[EngStride].static_row.distance = 15;
    drive(at(pc, base + 1024), at(pc, base + 1152), when);
    one(none());
    one(at(pc, base + 1280));
    expect_lines("silent lane 0 lines", line_of(base), '{48, 50});
    expect_latency("silent lane 0 latency", when, 0);

    // One PC on consecutive cycles: the entry and its reach are forwarded.
    start("one PC back to back");
    pc   = 64'h3000;
    base = 52'h60_0000;
    for (int i = 0; i < 5; i++) one(at(pc, base + 192 * i));
    expect_lines("back-to-back lines", line_of(base),
                 '{9, 12, 15, 18, 21, 24, 27, 30, 33, 36, 39, 42});

    // Two PCs of one set, alternating every cycle and then paired on the lanes.
    start("two PCs in one set");
    base = 52'h70_0000;
    for (int i = 0; i < 3; i++) begin
      one(at(64'h1000, base + 256 * i));
      one(at(64'h1080, base + 52'h1_0F00 - 320 * i));
    end
    expect_lines("alternating PCs", line_of(base),
                 '{12, 16, 20, 24, 1024 + 45, 1024 + 40, 1024 + 35, 1024 + 30});

    start("two PCs in one set on both lanes");
    for (int i = 0; i < 3; i++) begin
      one(at(64'h1000, base + 256 * i), at(64'h1080, base + 52'h1_0F00 - 320 * i));
    end
    expect_lines("paired PCs", line_of(base),
                 '{12, 16, 20, 24, 1024 + 45, 1024 + 40, 1024 + 35, 1024 + 30});

    // Nine PCs in one set: the pseudo-LRU evicts way 0, then way 4.
    start("pseudo-LRU replacement");
    base = 52'h80_0000;
    for (int n = 0; n < 8; n += 2) begin
      one(at(64'h1000 + 64'h80 * n, base + 52'h1000 * n), at(
          64'h1000 + 64'h80 * (n + 1), base + 52'h1000 * (n + 1)));
    end
    for (int n = 0; n < 8; n++) one(at(64'h1000 + PcW'(128 * n), base + PaW'(4096 * n + 256)));
    one(at(64'h1000 + 64'h80 * 8, base + 52'h1000 * 8));
    one(at(64'h1000, base + 512));
    one(at(64'h1080, base + 52'h1000 + 512));
    one(at(64'h1200, base + 52'h4000 + 512));
    one(at(64'h1100, base + 52'h2000 + 512));
    expect_lines("survivors trigger", line_of(base),
                 '{64 + 12, 64 + 16, 64 + 20, 64 + 24, 128 + 12, 128 + 16, 128 + 20, 128 + 24});

    // Descending stride of 128 with degree 8: the burst stops at the page start and the next
    // page starts again from ahead 0.
    start("descending across a page");
    settings.engine[EngStride].static_row = '{distance: 16, degree: 8, l2_fill: 1'b1};
    pc = 64'h4000;
    base = 52'h94_0000;
    for (int i = 0; i < 8; i++) begin
      one(at(pc, base + 52'h300 - 128 * i));
      one(none());
    end
    expect_lines("descending lines", line_of(base),
                 '{6, 4, 2, 0, -4, -6, -8, -10, -12, -14, -16, -18});

    // Distance 1, degree 8.
    start("distance 1");
    settings.engine[EngStride].static_row = '{distance: 1, degree: 8, l2_fill: 1'b1};
    pc = 64'h5000;
    base = 52'hA0_0000;
    for (int i = 0; i < 5; i++) begin
      one(at(pc, base + 64 * i));
      one(none());
    end
    expect_lines("distance 1 lines", line_of(base), '{3, 4, 5});

    // Distance 16, degree 1.
    start("degree 1");
    settings.engine[EngStride].static_row = '{distance: 16, degree: 1, l2_fill: 1'b1};
    base = 52'hB0_0000;
    for (int i = 0; i < 5; i++) begin
      one(at(pc, base + 128 * i));
      one(none());
    end
    expect_lines("degree 1 lines", line_of(base), '{6, 8, 10});

    // Distance 64, degree 8, one page a step inside a 2 MiB region.
    start("distance 64 in a 2 MiB region");
    settings.engine[EngStride].static_row = '{distance: 64, degree: 8, l2_fill: 1'b1};
    base = 52'hC0_0000;
    for (int p = 0; p < 13; p++) begin
      one(at(pc, base + 52'h1000 * p, 1'b1));
      idle(9);
    end
    offsets.delete();
    for (int p = 3; p <= 76; p++) offsets.push_back(64 * p);
    expect_lines("distance 64 lines", line_of(base), offsets);

    // Level 0 with shift 3: one trigger in eight goes through.
    start("level-0 sampling");
    settings.engine[EngStride].adaptive = 1'b1;
    set_level(3'd0);
    base = 52'hD0_0000;
    for (int i = 0; i < 11; i++) begin
      one(at(pc, base + 64 * i));
      one(none());
    end
    expect_lines("sampled lines", line_of(base), '{3, 11});
    expect_confs("sampled confidence", '{1, 3});

    // A stall on the candidate port keeps the order and loses nothing.
    start("candidate stall");
    pc = 64'h1000;
    base = 52'h10_0000;
    cand_ready = 1'b0;
    one(at(pc, base));
    one(at(pc, base + 256));
    one(at(pc, base + 512));
    one(at(pc, base + 768));
    idle(12);
    check("nothing taken during the stall", seen.size() == 0 && cand_valid);
    cand_ready = 1'b1;
    expect_lines("lines after the stall", line_of(base), '{12, 16, 20, 24, 28, 32, 36, 40});

    // A burst at the head for the age limit is dropped and counted once.
    start("age-out");
    settings.age_limit = 2;
    cand_ready = 1'b0;
    one(at(pc, base));
    one(at(pc, base + 256));
    one(at(pc, base + 512));
    idle(60);
    cand_ready = 1'b1;
    expect_lines("nothing after an age-out", line_of(base), '{});
    check("one age-out", age_outs == 1 && drops == 0);

    // Five bursts against four slots: one drop, four bursts delivered.
    start("burst drop");
    cand_ready = 1'b0;
    for (int n = 0; n < 5; n++) one(at(64'h6000 + 64'h80 * n, base + 52'h1000 * n));
    for (int n = 0; n < 5; n++) one(at(64'h6000 + 64'h80 * n, base + 52'h1000 * n + 256));
    for (int n = 0; n < 5; n++) one(at(64'h6000 + 64'h80 * n, base + 52'h1000 * n + 512));
    idle(8);
    cand_ready = 1'b1;
    offsets.delete();
    for (int n = 0; n < 4; n++) begin
      for (int k = 1; k <= 4; k++) offsets.push_back(64 * n + 8 + 4 * k);
    end
    expect_lines("four bursts delivered", line_of(base), offsets);
    check("one burst drop", drops == 1 && age_outs == 0);

    // Flush empties the FIFO without counting.
    start("flush");
    cand_ready = 1'b0;
    one(at(pc, base));
    one(at(pc, base + 256));
    one(at(pc, base + 512));
    idle(6);
    @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush  = 1'b0;
    cand_ready = 1'b1;
    expect_lines("nothing after a flush", line_of(base), '{});
    check("flush counts nothing", drops == 0 && age_outs == 0);

    // Covered marks follow the trigger condition, whatever the burst.
    start("covered marks");
    begin
      int when0;
      int when1;
      int when2;
      int when3;
      int when4;
      pc   = 64'h7000;
      base = 52'h30_0000;
      drive(at(pc, base), none(), when0);
      drive(at(pc, base + 256), none(), when1);
      drive(at(pc, base + 512), none(), when2);
      drive(at(pc, base + 768), at(pc, base + 1024), when3);
      drive(at(pc, base + 1024), at(pc, base + 1100), when4);
      expect_marks("marks on matches only",
                   '{when2 * NumLanes, when3 * NumLanes, when3 * NumLanes + 1});

      start("covered marks without a burst");
      settings.engine[EngStride].static_row.degree = '0;
      drive(at(pc, base), none(), when0);
      drive(at(pc, base + 256), none(), when1);
      drive(at(pc, base + 512), none(), when2);
      drive(at(pc, base + 768), none(), when3);
      expect_marks("marks at degree 0", '{when2 * NumLanes, when3 * NumLanes});
      check("no candidates at degree 0", seen.size() == 0);

      start("covered marks under the threshold");
      settings.stride_conf_threshold = 3;
      for (int n = 0; n < 6; n++) drive(none(), at(pc, base + 256 * n), when0);
      expect_marks("mark from the fifth access",
                   '{(when0 - 1) * NumLanes + 1, when0 * NumLanes + 1});

      start("no marks while disabled");
      settings.engine[EngStride].enable = 1'b0;
      for (int n = 0; n < 6; n++) one(at(pc, base + 256 * n));
      expect_marks("no marks", '{});
    end

    $display("apf_stride_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_stride_tb: failures");
    $finish;
  end

endmodule
