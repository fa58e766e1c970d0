// Unit testbench of the correlation engine, its table sweep and its burst FIFO.
module apf_corr_tb;
  import apf_pkg::*;

  localparam int unsigned Ways = 2;
  localparam int unsigned Sets = DefaultCfg.CorrEntries / Ways;
  localparam int unsigned History = DefaultCfg.CorrHistory;
  localparam int unsigned BurstDepth = DefaultCfg.BurstDepth;
  localparam logic [31:0] Multiplier = 32'h3BFBA091;
  localparam int unsigned LastIndex = 2047;  // last set of the full-size index
  localparam int unsigned SearchLimit = 1 << 20;  // lines tried for a set
  localparam int unsigned NearLatency = 3;  // exit to burst push at distance 1
  localparam int unsigned FarLatency = 4;
  localparam int unsigned DrainLimit = 1000;  // cycles, far above eight exits
  localparam int unsigned DrainPerAccess = 4;  // cycles, above the longest exit spacing
  localparam int unsigned ShownLines = 20;

  typedef struct {
    logic [LineW-1:0] line;
    logic [ConfW-1:0] conf;
    fill_e            fill;
    engine_e          source;
    logic             no_limit;
    int               cycle;
  } seen_t;

  typedef struct {
    obs_t access;
    int ready;  // first cycle at the FIFO head
  } queued_t;

  typedef struct {
    bit               valid;
    logic [20:0]      tag;
    logic [LineW-1:0] succ0;
    bit               succ1_valid;
    logic [LineW-1:0] succ1;
  } model_entry_t;

  typedef struct {
    model_entry_t way[Ways];
    int           mru;
  } model_set_t;

  typedef struct {
    int               cycle;    // burst push cycle
    bit               hit;
    logic [LineW-1:0] first;
    logic [LineW-1:0] second;
    bit               pair;
    fill_e            fill;
    bit               sampled;
    int               shift;
  } prediction_t;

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
  table_events_t table_events;
  logic sweep_busy;

  apf_corr #(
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
      .events_o      (events),
      .table_events_o(table_events),
      .sweep_busy_o  (sweep_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;  // 0 is the first cycle after reset
  seen_t seen[$];
  queued_t queue[$];
  int burst_drops;
  int age_outs;
  int sweep_drops;
  bit generation;

  assign tick = (cycle % TickCycles) == 0;

  // REFERENCE
  model_set_t table_model[Sets];
  logic [LineW-1:0] history_model[$];
  prediction_t predictions[$];
  int sweep_until;
  int last_busy;  // last cycle with the sweep running
  int last_exit;
  int last_spacing;
  int sample;
  int exits;
  int expected_drops;
  int timing_errors;
  int sweep_errors;
  int compared;
  int mismatches;

  function automatic logic [31:0] hash_of(input logic [LineW-1:0] line);
    return line[31:0] * Multiplier;
  endfunction

  function automatic int full_index(input logic [LineW-1:0] line);
    logic [31:0] hash;
    hash = hash_of(line);
    return int'(hash[31:21]);
  endfunction

  function automatic int index_of(input logic [LineW-1:0] line);
    return full_index(line) % Sets;
  endfunction

  function automatic logic [20:0] tag_of(input logic [LineW-1:0] line);
    logic [31:0] hash;
    hash = hash_of(line);
    return hash[20:0];
  endfunction

  // Way of a set that holds the line, way 0 first, or -1
  function automatic int way_of(input model_set_t set, input logic [LineW-1:0] line);
    for (int w = 0; w < Ways; w++) begin
      if (set.way[w].valid && (set.way[w].tag == tag_of(line))) return w;
    end
    return -1;
  endfunction

  // First line after the given one with the given full-size index. Lines that differ in bits 31:0
  // and share an index have different tags.
  function automatic logic [LineW-1:0] line_in_set(input int index, input logic [LineW-1:0] after);
    logic [LineW-1:0] line;
    line = after;
    for (int n = 0; n < SearchLimit; n++) begin
      line = line + 1'b1;
      if (full_index(line) == index) return line;
    end
    $fatal(1, "apf_corr_tb: no line in set %0d after %h", index, after);
    return line;
  endfunction

  function automatic void model_reset();
    foreach (table_model[i]) table_model[i] = '{default: 0};
    history_model.delete();
    predictions.delete();
    sweep_until = Sets;
    last_exit = -100;
    last_spacing = 1;
    sample = 0;
    exits = 0;
    expected_drops = 0;
  endfunction

  function automatic level_row_t row_now(input bit gen);
    logic [LevelW-1:0] value;
    value = level[gen][EngCorr];
    if (!settings.engine[EngCorr].adaptive) return settings.engine[EngCorr].static_row;
    return settings.engine[EngCorr].rows[(value>4)?4 : value];
  endfunction

  // One access leaving the intake FIFO in this cycle, with the settings of this cycle
  function automatic void model_exit(input obs_t access);
    logic [LineW-1:0] line;
    level_row_t row;
    prediction_t guess;
    model_set_t set;
    model_entry_t entry;
    int way;
    logic [LineW-1:0] past;
    int distance;
    exits++;
    last_exit = cycle;
    if (cycle < sweep_until) begin
      expected_drops++;
      last_spacing = 1;
      return;
    end
    if (!settings.engine[EngCorr].enable) begin
      last_spacing = 1;
      return;
    end
    line = line_of(access.addr);
    row = row_now(access.gen);
    distance = int'(row.distance);
    last_spacing = (distance == 1) ? 2 : 3;

    set = table_model[index_of(line)];
    way = way_of(set, line);
    guess = '{default: 0, fill: FillL2};
    guess.cycle = cycle + ((distance == 1) ? NearLatency : FarLatency);
    guess.hit = way >= 0;
    if (guess.hit) begin
      entry = set.way[way];
      guess.first = entry.succ0;
      guess.second = entry.succ1;
      guess.pair = (row.degree >= 2) && entry.succ1_valid && (entry.succ1 != entry.succ0);
    end
    guess.fill = (row.l2_fill && (CorrConf >= settings.l2_fill_threshold)) ? FillL2 : FillLlc;
    guess.sampled = settings.engine[EngCorr].adaptive && (level[access.gen][EngCorr] == 0);
    guess.shift = int'(settings.level0_shift);
    predictions.push_back(guess);

    if (history_model.size() >= distance) begin
      past = history_model[distance-1];
      set  = table_model[index_of(past)];
      way  = way_of(set, past);
      if (way >= 0) begin
        if (set.way[way].succ0 != line) begin
          set.way[way].succ1 = set.way[way].succ0;
          set.way[way].succ1_valid = 1'b1;
          set.way[way].succ0 = line;
        end
      end else begin
        if (!set.way[0].valid) way = 0;
        else if (!set.way[1].valid) way = 1;
        else way = 1 - set.mru;
        set.way[way] = '{
            valid: 1'b1,
            tag: tag_of(past),
            succ0: line,
            succ1_valid: 1'b0,
            succ1: '0
        };
      end
      set.mru = way;
      table_model[index_of(past)] = set;
    end
    history_model.push_front(line);
    if (history_model.size() > History) void'(history_model.pop_back());
  endfunction

  function automatic void model_flush();
    prediction_t kept[$];
    sweep_until = cycle + Sets;
    foreach (table_model[i]) table_model[i] = '{default: 0};
    history_model.delete();
    foreach (predictions[i]) if (predictions[i].cycle < cycle) kept.push_back(predictions[i]);
    predictions = kept;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit allowed;
      bit want_push;
      prediction_t due;

      if (cmd.flush) model_flush();

      // Burst push of this cycle
      want_push = 1'b0;
      if ((predictions.size() != 0) && (predictions[0].cycle == cycle)) begin
        due = predictions.pop_front();
        if (due.hit) begin
          want_push = 1'b1;
          if (due.sampled) begin
            want_push = sample == 0;
            sample = (sample + 1) & ((1 << due.shift) - 1);
          end
        end
      end
      if (dut.push || want_push) begin
        bit ok;
        ok = dut.push && want_push && (dut.found.succ0 == due.first)
            && (dut.pair == due.pair) && (dut.predicted.fill == due.fill)
            && (!due.pair || (dut.found.succ1 == due.second));
        compared++;
        if (!ok) begin
          mismatches++;
          if (mismatches <= 10) begin
            $display("  burst mismatch in cycle %0d: push %0d first %h pair %0d, model %0d %h %0d",
                     cycle, dut.push, dut.found.succ0, dut.pair, want_push, due.first, due.pair);
          end
        end
      end

      // Exit timing and the sweep window
      allowed = intake_valid && (cycle >= last_exit + last_spacing);
      if (allowed != intake_ready) begin
        timing_errors++;
        if (timing_errors <= 10) begin
          $display("  exit mismatch in cycle %0d: ready %0d, model %0d", cycle, intake_ready,
                   allowed);
        end
      end
      if (sweep_busy) last_busy = cycle;
      if (sweep_busy != (cycle < sweep_until)) begin
        sweep_errors++;
        if (sweep_errors <= 10) $display("  sweep busy %0d in cycle %0d", sweep_busy, cycle);
      end
      if (intake_ready && intake_valid) model_exit(queue.pop_front().access);

      if (cand_valid && cand_ready) begin
        seen.push_back('{cand.line, cand.conf, cand.fill, cand.source, cand.no_limit, cycle});
      end
      burst_drops += int'(events.burst_drop);
      age_outs += int'(events.burst_age_out);
      sweep_drops += int'(table_events.sweep_drop);
      if (table_events.pattern_drop) sweep_errors++;
      cycle++;
    end
  end

  // The FIFO head is shown from the cycle it becomes ready
  always @(negedge clk) begin
    intake_valid <= rst_n && (queue.size() != 0) && (queue[0].ready <= cycle);
    intake <= (queue.size() != 0) ? queue[0].access : '0;
  end

  // HELPERS
  function automatic settings_t reset_settings();
    settings_t result;
    result = '0;
    for (int e = 0; e < NumEngines; e++) begin
      result.engine[e].enable = 1'b1;
      result.engine[e].adaptive = 1'b1;
      result.engine[e].static_row = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[0] = '{distance: 4, degree: 1, l2_fill: 1'b1};
      result.engine[e].rows[1] = '{distance: 8, degree: 2, l2_fill: 1'b1};
      result.engine[e].rows[2] = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[3] = '{distance: 32, degree: 6, l2_fill: 1'b1};
      result.engine[e].rows[4] = '{distance: 64, degree: 8, l2_fill: 1'b1};
    end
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

  function automatic void set_static(input int distance, input int degree, input bit l2 = 1'b1);
    settings.engine[EngCorr].adaptive = 1'b0;
    settings.engine[EngCorr].static_row = '{
        distance: DistW'(distance),
        degree: DegW'(degree),
        l2_fill: l2
    };
  endfunction

  function automatic void set_level(input bit gen, input logic [LevelW-1:0] value);
    for (int e = 0; e < NumEngines; e++) level[gen][e] = value;
  endfunction

  // Queues one access, ready at the FIFO head after the given delay
  function automatic void send(input logic [LineW-1:0] line, input int delay = 0);
    obs_t access;
    access = '0;
    access.valid = 1'b1;
    access.pc = 64'h4000;
    access.addr = {line, {LineOffW{1'b0}}};
    access.kind = AccMiss;
    access.gen = generation;
    queue.push_back('{access, cycle + delay});
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // An intake that stops popping fails here rather than hanging the run
  task automatic drain();
    int waited;
    int limit;
    waited = 0;
    limit  = DrainLimit + DrainPerAccess * queue.size();
    while ((queue.size() != 0) && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    if (queue.size() != 0) begin
      check($sformatf("intake drains within %0d cycles", limit), 1'b0);
      queue.delete();
    end
    idle(20);
  endtask

  task automatic sweep_wait();
    while (sweep_busy || cmd.flush) @(negedge clk);
  endtask

  // Reset, then wait out the sweep unless told otherwise
  task automatic start(input string name, input bit wait_sweep = 1'b1);
    $display("apf_corr_tb: %s", name);
    @(negedge clk);
    rst_n = 1'b0;
    settings = reset_settings();
    set_level(1'b0, 3'd2);
    set_level(1'b1, 3'd2);
    generation = 1'b0;
    cmd = '0;
    cand_ready = 1'b1;
    queue.delete();
    repeat (3) @(negedge clk);
    model_reset();
    cycle = 0;
    rst_n = 1'b1;
    if (wait_sweep) sweep_wait();
    seen.delete();
    burst_drops = 0;
    age_outs = 0;
    sweep_drops = 0;
  endtask

  task automatic flush_now();
    @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush = 1'b0;
  endtask

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("apf_corr_tb: FAIL %s", name);
    end
  endtask

  // Compares the candidates seen since the last call with the given lines
  task automatic expect_lines(input string name, input logic [LineW-1:0] lines[$],
                              input fill_e fill = FillL2);
    bit ok;
    drain();
    ok = seen.size() == lines.size();
    foreach (lines[i]) begin
      if (ok && (seen[i].line != lines[i])) ok = 1'b0;
      if (ok && ((seen[i].conf != CorrConf) || (seen[i].source != EngCorr))) ok = 1'b0;
      if (ok && (!seen[i].no_limit || (seen[i].fill != fill))) ok = 1'b0;
    end
    if (!ok) begin
      $display("  expected %0d lines, saw %0d", lines.size(), seen.size());
      foreach (lines[i]) if (i < ShownLines) $display("  expected %h", lines[i]);
      foreach (seen[i]) begin
        if (i < ShownLines) begin
          $display("  saw      %h conf %0d fill %0d", seen[i].line, seen[i].conf, seen[i].fill);
        end
      end
    end
    seen.delete();
    check(name, ok);
  endtask

  // Sends each line and waits for its candidates, so the FIFO timing is not involved
  task automatic walk(input logic [LineW-1:0] lines[$]);
    foreach (lines[i]) begin
      send(lines[i]);
      idle(8);
    end
  endtask

  // Same index and tag, other bits 45:32
  function automatic logic [LineW-1:0] alias_of(input logic [LineW-1:0] line);
    return {~line[LineW-1:32], line[31:0]};
  endfunction

  // Line with the given hash, from the inverse of the odd multiplier by Newton steps
  function automatic logic [LineW-1:0] line_of_hash(input logic [31:0] hash);
    logic [31:0] inverse;
    inverse = Multiplier;
    repeat (5) inverse = inverse * (32'd2 - Multiplier * inverse);
    return LineW'(hash * inverse);
  endfunction

  // Lines from the first at the given pitch, one of them skipped whenever its set holds two
  function automatic void straddle(input logic [LineW-1:0] first, input int pitch,
                                   output logic [LineW-1:0] lines[$]);
    int taken[Sets];
    logic [LineW-1:0] line;
    lines.delete();
    foreach (taken[i]) taken[i] = 0;
    line = first;
    while (lines.size() < Sets) begin
      if (taken[index_of(line)] < Ways) begin
        taken[index_of(line)]++;
        lines.push_back(line);
      end
      line = line + LineW'(pitch);
    end
  endfunction

  // TESTS
  // Five lines in five sets of the reduced table as well
  localparam logic [LineW-1:0] A = 46'h0123_4567_8;
  localparam logic [LineW-1:0] B = 46'h0222_0000_1;
  localparam logic [LineW-1:0] C = 46'h0333_1111_9;
  localparam logic [LineW-1:0] D = 46'h0444_2223_1;
  localparam logic [LineW-1:0] E = 46'h0555_3334_A;
  localparam logic [LineW-1:0] Boundary8M = 46'h2_0000;  // first line past 8 MiB

  initial begin
    logic [LineW-1:0] lines[$];
    logic [LineW-1:0] expected[$];
    logic [LineW-1:0] x;
    logic [LineW-1:0] y;
    logic [LineW-1:0] pool[48];
    logic [LineW-1:0] probe;
    int chase[48];
    int seed;
    int run;
    int hash_errors;
    int distinct[$];

    passed = 0;
    failed = 0;
    compared = 0;
    mismatches = 0;
    timing_errors = 0;
    sweep_errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    intake_valid = 1'b0;
    intake = '0;
    settings = reset_settings();
    cmd = '0;
    cand_ready = 1'b1;
    level = '0;

    // The package's hash against a plain multiply, on edge values and random lines
    $display("apf_corr_tb: multiplicative hash");
    hash_errors = 0;
    for (int n = 0; n < 20000 + 16; n++) begin
      case (n)
        0: probe = '0;
        1: probe = 46'd1;
        2: probe = '1;
        3: probe = 46'hFFFF_FFFF;
        4: probe = 46'h8000_0000;
        5: probe = {14'h3FFF, 32'h0};
        6: probe = 46'h5555_5555;
        7: probe = 46'hAAAA_AAAA;
        8: probe = LineW'(Multiplier);
        9: probe = line_of_hash(32'd1);
        10: probe = line_of_hash(32'hFFFF_FFFF);
        11: probe = line_of_hash(32'h8000_0000);
        12: probe = line_of_hash(32'h001F_FFFF);  // set 0, tag all ones
        13: probe = line_of_hash(32'hFFE0_0000);  // last set, tag 0
        14: probe = line_of_hash(32'h0020_0000);
        15: probe = Boundary8M;
        default: probe = LineW'({$urandom, $urandom});
      endcase
      if (corr_hash(probe) != hash_of(probe)) begin
        hash_errors++;
        if (hash_errors <= 10) begin
          $display("  hash of %h is %h, expected %h", probe, corr_hash(probe), hash_of(probe));
        end
      end
    end
    check("hash is the low 32 line bits times the multiplier", hash_errors == 0);
    check("the inverse gives back the hash", (hash_of(line_of_hash(32'h0123_4567)
          ) == 32'h0123_4567) && (full_index(line_of_hash(32'hFFE0_0000)) == int'(LastIndex)));
    check("lines 2^32 apart share set and tag", (full_index(46'd0) == full_index(46'h1_0000_0000
          )) && (tag_of(46'd0) == tag_of(46'h1_0000_0000)));
    distinct = '{index_of(A), index_of(B), index_of(C), index_of(D), index_of(E)};
    check("A to E take five sets", distinct.unique().size() == 5);

    // Accesses in the sweep after reset are dropped one a cycle and counted. The busy window is
    // checked in every cycle against cycles 0 to Sets - 1.
    start("sweep after reset", 1'b0);
    set_static(1, 1);
    idle(2);
    send(A);
    send(B);
    for (int k = 0; k < 8; k++) send(C + LineW'(k));
    idle(20);
    check("sweep drops after reset", (sweep_drops == 10) && (expected_drops == 10));
    sweep_wait();
    check("sweep length after reset", last_busy == int'(Sets) - 1);
    walk('{A});
    expect_lines("nothing recorded during the sweep", '{});

    // Distance 1, degree 1: A B C A predicts B.
    start("distance 1, degree 1");
    set_static(1, 1);
    walk('{A, B, C, A});
    expect_lines("A predicts B", '{B});
    walk('{B});
    expect_lines("B predicts C", '{C});

    // Degree 2: A B A C A. The entry of A holds C and then B.
    start("degree 2");
    set_static(1, 2);
    walk('{A, B, A, C, A});
    expect_lines("A predicts C then B", '{B, C, B});

    // A repeated successor changes nothing, so succ1 stays empty.
    start("repeated successor");
    set_static(1, 2);
    walk('{A, B, A, B, A});
    expect_lines("A predicts B alone", '{B, A, B});

    // X and Y share A's set with other tags. A takes way 0, X the invalid way 1, A is trained
    // again and becomes mru, so Y replaces X. Each probe then trains the set once more.
    start("set conflict at distance 1");
    set_static(1, 2);
    x = line_in_set(full_index(A), A);
    y = line_in_set(full_index(A), x);
    check("X and Y share A's set", (index_of(x) == index_of(A)) && (index_of(y) == index_of(A
          )) && (tag_of(x) != tag_of(A)) && (tag_of(y) != tag_of(A)) && (tag_of(x) != tag_of(y)));
    walk('{A, B, x, C, A, D, y, E});
    expect_lines("A hits way 0 beside X", '{B});
    walk('{A});
    expect_lines("A hits way 0", '{D, B});
    walk('{x});
    expect_lines("X was replaced as the way that was not mru", '{});
    walk('{y});
    expect_lines("Y hits way 1", '{E});
    // Y's probe trained X->Y in place of Y (A was mru). Y then misses and Y->Y replaces A in way 0
    // (X is mru), while X still predicts Y.
    walk('{y, A, x});
    expect_lines("replacements follow mru", '{y});

    // The same conflict trained and probed at distance 2
    start("set conflict at distance 2");
    set_static(2, 2);
    x = line_in_set(full_index(A), A);
    y = line_in_set(full_index(A), x);
    walk('{A, B, x, C, y, D});
    expect_lines("nothing yet", '{});
    walk('{A, x});
    expect_lines("A and X hit their ways", '{x, y});
    walk('{y});
    expect_lines("Y replaced A as the way that was not mru", '{A});

    // A line trained through the far write slot and then through the adjacent one, in way 1
    start("one line trained from both write slots");
    set_static(1, 2);
    x = line_in_set(full_index(A), A);
    walk('{x, B});
    set_static(2, 2);
    walk('{A, C, D});
    set_static(1, 2);
    walk('{A, E, A, x});
    expect_lines("far then adjacent training of one entry", '{D, E, D, A, B});

    // A far write that finds A->B already recorded still makes A's way mru, so Y then replaces X.
    start("far write that only moves mru");
    set_static(1, 2);
    x = line_in_set(full_index(A), A);
    y = line_in_set(full_index(A), x);
    walk('{A, B, x, C});
    set_static(2, 2);
    walk('{A, D, B});
    set_static(1, 2);
    walk('{y, E, A, x});
    expect_lines("Y replaced X", '{B, x, B});

    // One access reads and writes one set: A A B A trains A->A, then A->B from the held row.
    start("prediction and training on one set");
    set_static(1, 2);
    walk('{A, A, B, A});
    expect_lines("A predicts B then A", '{B, A});

    // Back to back at distance 1 the held row carries the write of the access before. A's
    // access writes X into way 1 of the set it has just read, and C's write to A must keep it.
    start("distance 1 back to back on one set");
    set_static(1, 2);
    x = line_in_set(full_index(A), A);
    walk('{A, B});
    send(x);
    send(A);
    send(C);
    drain();
    walk('{A, x});
    expect_lines("held row merges the write", '{B, C, B, A});

    // The last set, which the full-size index now reaches, and set 0. Line 2^32 has line 0's set
    // and tag, so the two are one line, and Z shares set 0 with another tag.
    start("last set and set 0");
    set_static(1, 1);
    x = line_of_hash(32'hFFE0_0000);
    y = 46'h1_0000_0000;
    probe = line_in_set(0, 46'h2_0000_0000);
    check("lines in the last set and set 0", (index_of(x) == int'(Sets) - 1) && (index_of(y
          ) == 0) && (index_of(probe) == 0) && (tag_of(probe) != tag_of(46'd0)));
    walk('{x, y, B});
    walk('{46'd0});
    walk('{probe});
    walk('{x, y});
    expect_lines("line 0 is line 2^32", '{B, y, probe});

    // Lines that straddle 8 MiB, at most two a set, predict every successor on the second pass.
    // The full-size table takes a contiguous run of 2,048 lines. The reduced set moves about once
    // in eight lines, so its run skips lines.
    start("8 MiB straddle");
    set_static(1, 1);
    straddle(Boundary8M - LineW'(Sets / 2), 1, lines);
    if (Sets == 2048) begin
      check("a contiguous run fits", lines[$] - lines[0] == LineW'(Sets - 1));
    end
    check("the run straddles 8 MiB", (lines[0] < Boundary8M) && (lines[$] >= Boundary8M));
    foreach (lines[k]) send(lines[k]);
    expect_lines("first pass", '{});
    foreach (lines[k]) send(lines[k]);
    expected = lines[1:$];
    expected.push_back(lines[0]);
    expect_lines("second pass predicts every node", expected);

    // A power-of-two pitch keeps the full-size run as well.
    if (Sets == 2048) begin
      start("8 MiB straddle at a 4 KiB pitch");
      set_static(1, 1);
      straddle(Boundary8M - LineW'(64 * 1024), 64, lines);
      check("a run at a 4 KiB pitch fits", lines[$] - lines[0] == LineW'(64 * (Sets - 1)));
      foreach (lines[k]) send(lines[k]);
      expect_lines("first pass", '{});
      foreach (lines[k]) send(lines[k]);
      expected = lines[1:$];
      expected.push_back(lines[0]);
      expect_lines("second pass predicts every node", expected);
    end

    // Distance History: line k trains line k - History, so line 0 predicts line History.
    start("longest distance");
    set_static(History, 2);
    for (int k = 0; k < History + 6; k++) send(46'h1000_0000 + LineW'(k * 4099));
    drain();
    walk('{46'h1000_0000, 46'h1000_0000 + LineW'(5 * 4099)});
    expect_lines(
        "longest distance successors",
        '{46'h1000_0000 + LineW'(History * 4099), 46'h1000_0000 + LineW'((History + 5) * 4099)});

    // Distance 2 back to back: A B C D E trains A->C, B->D, C->E.
    start("distance 2 back to back");
    set_static(2, 1);
    send(A);
    send(B);
    send(C);
    send(D);
    send(E);
    drain();
    walk('{B, C, A});
    expect_lines("distance 2 successors", '{D, E, C});
    // FIFO exit spacing: 2 cycles at distance 1, 3 at larger distances, 1 when disabled. The
    // checker compares every cycle's pop with the spacing rule.
    start("exit spacing");
    set_static(1, 1);
    for (int k = 0; k < 8; k++) send(B + LineW'(k));
    drain();
    set_static(5, 1);
    for (int k = 0; k < 8; k++) send(C + LineW'(k));
    drain();
    settings.engine[EngCorr].enable = 1'b0;
    for (int k = 0; k < 8; k++) send(D + LineW'(k));
    drain();
    settings.engine[EngCorr].enable = 1'b1;
    check("exit spacing follows the rule", timing_errors == 0);

    // A disabled engine discards its accesses and keeps the history: with A B, then C while
    // disabled, then D, D trains B.
    start("engine off");
    set_static(1, 1);
    walk('{A, B});
    settings.engine[EngCorr].enable = 1'b0;
    walk('{C});
    settings.engine[EngCorr].enable = 1'b1;
    walk('{D, B});
    expect_lines("disabled access skipped", '{D});

    // Bursts wait while the port is stalled, and disabling empties the FIFO without counting.
    start("disable empties the burst FIFO");
    set_static(1, 1);
    walk('{A, B, A});
    seen.delete();
    cand_ready = 1'b0;
    walk('{A});
    settings.engine[EngCorr].enable = 1'b0;
    idle(2);
    settings.engine[EngCorr].enable = 1'b1;
    cand_ready = 1'b1;
    expect_lines("nothing after the disable", '{});
    check("disable counts nothing", (burst_drops == 0) && (age_outs == 0));

    // Static row against adaptive rows: level 1 has degree 2, level 0 degree 1.
    start("static and adaptive");
    set_static(1, 1);
    walk('{A, B, A, C});
    settings.engine[EngCorr].adaptive = 1'b1;
    settings.engine[EngCorr].rows[1]  = '{distance: 1, degree: 2, l2_fill: 1'b1};
    set_level(1'b0, 3'd1);
    walk('{A});
    expect_lines("adaptive at level 1", '{B, C, B}, FillL2);
    seen.delete();
    set_static(1, 1, 1'b1);
    settings.l2_fill_threshold = 2;
    walk('{A});
    expect_lines("threshold above the confidence fills the LLC", '{C}, FillLlc);

    // Level-0 sampling with shift 2: of eight predictions the first and fifth go through.
    start("level-0 sampling");
    settings.engine[EngCorr].adaptive = 1'b1;
    settings.engine[EngCorr].rows[0] = '{distance: 1, degree: 1, l2_fill: 1'b1};
    settings.engine[EngCorr].rows[2] = '{distance: 1, degree: 1, l2_fill: 1'b1};
    settings.level0_shift = 2;
    set_level(1'b1, 3'd0);
    walk('{A, B, C, D, E});
    generation = 1'b1;
    walk('{A, B, C, D, A, B, C, D});
    expect_lines("sampled predictions", '{B, B});

    // Six bursts against the burst FIFO while stalled: the rest are dropped.
    start("burst drops");
    set_static(1, 1);
    walk('{A, B, C, D, E, A});
    seen.delete();
    cand_ready = 1'b0;
    walk('{A, B, C, D, A, B});
    idle(5);
    cand_ready = 1'b1;
    expected   = '{B, C, D, E, A, B};
    expected   = expected[0:BurstDepth-1];
    expect_lines("a FIFO of bursts kept", expected);
    check("the other bursts dropped", (burst_drops == 6 - BurstDepth) && (age_outs == 0));

    // Age limit 2 ticks: a burst that waits 32 cycles ages out, counted once.
    start("age-out");
    set_static(1, 2);
    settings.age_limit = 2;
    walk('{A, B, A, C});
    seen.delete();
    cand_ready = 1'b0;
    walk('{A});
    idle(40);
    cand_ready = 1'b1;
    expect_lines("aged burst issues nothing", '{});
    check("one age-out", (age_outs == 1) && (burst_drops == 0));

    // Flush: a new sweep from the flush cycle with counted drops, an empty table and history.
    start("sweep after flush");
    set_static(1, 1);
    walk('{A, B, C});
    flush_now();
    for (int k = 0; k < 5; k++) send(D + LineW'(k));
    idle(10);
    check("sweep drops after flush", sweep_drops == 5);
    sweep_wait();
    walk('{D, A, E});
    expect_lines("table and history emptied", '{});
    walk('{D});
    expect_lines("training after the sweep", '{A});

    // A flush ends the work of an access that has just left: no candidate comes of it.
    start("flush ends work in progress");
    set_static(1, 1);
    walk('{A, B});
    send(A);
    idle(1);
    cmd.flush = 1'b1;
    idle(1);
    cmd.flush = 1'b0;
    sweep_wait();
    expect_lines("flushed prediction dropped", '{});

    check("exit timing in the directed tests", timing_errors == 0);
    check("sweep window in the directed tests", sweep_errors == 0);

    // A pointer chase over 48 lines, many sharing a set, with random jumps, settings, gaps,
    // stalls, levels, enables and rare flushes. The queue is held to the intake FIFO's 8 entries.
    // Every burst push is compared with the reference.
    start("random traffic");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("apf_corr_tb: seed %0d", seed);
    void'($urandom(seed));
    // Every fourth line is random, the next shares its set, the next is an alias of it and the
    // last sits in set 0, the last set or the random line's set.
    for (int k = 0; k < 48; k++) begin
      case (k % 4)
        0: pool[k] = LineW'({$urandom, $urandom});
        1: pool[k] = line_in_set(full_index(pool[k-1]), LineW'({$urandom, $urandom}));
        2: pool[k] = alias_of(pool[k-(1+$urandom%2)]);
        default: begin
          run = int'($urandom % 3);
          pool[k] = line_in_set(
              (run == 0) ? 0 : (run == 1) ? int'(LastIndex) : full_index(
                  pool[k-3]
              ),
              LineW'({
                $urandom, $urandom
              })
          );
        end
      endcase
    end
    for (int k = 0; k < 48; k++) chase[k] = int'($urandom % 48);
    for (int n = 0, at = 0; n < 30000; n++) begin
      if ($urandom % 50 == 0) begin
        settings.engine[EngCorr].adaptive = ($urandom % 2) == 0;
        settings.engine[EngCorr].static_row.distance = DistW'(($urandom % 2 == 0) ? 1
                                                              : 1 + $urandom % 64);
        settings.engine[EngCorr].static_row.degree = DegW'(1 + $urandom % 8);
        settings.engine[EngCorr].rows[0].distance = DistW'(1 + $urandom % 3);
        settings.engine[EngCorr].rows[1].distance = 1;
        settings.level0_shift = SampleShiftW'($urandom % 3);
        settings.l2_fill_threshold = ConfW'($urandom % 3);
        set_level(1'b0, LevelW'($urandom % 5));
        set_level(1'b1, LevelW'($urandom % 5));
      end
      settings.engine[EngCorr].enable = ($urandom % 40) != 0;
      cand_ready = ($urandom % 6) != 0;
      cmd.flush = ($urandom % 10000) == 0;
      generation = ($urandom % 2) == 0;
      if (($urandom % 3 != 0) && (queue.size() < 8)) begin
        at = ($urandom % 5 == 0) ? int'($urandom % 48) : chase[at];
        send(pool[at], int'($urandom % 3));
      end
      @(negedge clk);
      cmd.flush = 1'b0;
    end
    cand_ready = 1'b1;
    settings.engine[EngCorr].enable = 1'b1;
    drain();
    $display("apf_corr_tb: random traffic: %0d exits, %0d sweep drops, %0d candidates, %0d pushes",
             exits, sweep_drops, seen.size(), compared);
    check("random traffic gives candidates", seen.size() != 0);
    check("every burst push equals the reference", (mismatches == 0) && (compared != 0));
    check("exit timing over all tests", timing_errors == 0);
    check("sweep window over all tests", sweep_errors == 0);
    check("sweep drops over all tests", sweep_drops == expected_drops);

    $display("apf_corr_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_corr_tb: failures");
    $finish;
  end

endmodule
