// Unit testbench of the correlation engine, its table sweep and its burst FIFO.
module apf_corr_tb;
  import apf_pkg::*;

  localparam int unsigned Ways = 2;
  localparam int unsigned Rows = DefaultCfg.CorrEntries / Ways;  // entries of each way
  localparam int unsigned History = DefaultCfg.CorrHistory;
  localparam int unsigned BurstDepth = DefaultCfg.BurstDepth;
  localparam logic [31:0] Multiplier = 32'h3BFBA091;
  localparam int unsigned IndexW = 11;
  localparam int unsigned TagW = 21;
  localparam int unsigned StampW = 8;
  localparam int unsigned LastIndex = 2047;  // last entry of the full-size index
  localparam int unsigned SearchLimit = 1 << 21;  // tags tried for a partner line
  localparam int unsigned StampPeriod = 1 << StampW;
  localparam int unsigned NearLatency = 3;  // exit to burst push at distance 1
  localparam int unsigned FarLatency = 4;
  localparam int unsigned DrainLimit = 1000;  // cycles, far above eight exits
  localparam int unsigned DrainPerAccess = 4;  // cycles, above the longest exit spacing
  localparam int unsigned ShownLines = 20;
  localparam int unsigned PlanTries = 64;  // partners tried for a planned line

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
    bit                valid;
    logic [TagW-1:0]   tag;
    logic [LineW-1:0]  succ0;
    bit                succ1_valid;
    logic [LineW-1:0]  succ1;
    logic [StampW-1:0] stamp;
  } model_entry_t;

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
  model_entry_t table_model[Ways][Rows];
  logic [StampW-1:0] count_model;  // T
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
  int marked_mismatches;  // counts at the start of a back-to-back test
  int marked_timing_errors;
  int marked_sweep_errors;

  function automatic logic [31:0] hash_of(input logic [LineW-1:0] line);
    return line[31:0] * Multiplier;
  endfunction

  function automatic logic [IndexW-1:0] index0_of(input logic [LineW-1:0] line);
    return line[10:0] ^ line[15:5] ^ line[21:11] ^ {1'b0, line[31:22]};
  endfunction

  function automatic logic [IndexW-1:0] index1_of(input logic [LineW-1:0] line);
    logic [31:0] hash;
    hash = hash_of(line);
    return hash[31:21];
  endfunction

  function automatic logic [IndexW-1:0] full_index(input int way, input logic [LineW-1:0] line);
    return (way == 0) ? index0_of(line) : index1_of(line);
  endfunction

  function automatic logic [TagW-1:0] tag_of(input int way, input logic [LineW-1:0] line);
    logic [31:0] hash;
    hash = hash_of(line);
    return (way == 0) ? line[31:11] : hash[20:0];
  endfunction

  // A reduced table keeps the low index bits
  function automatic int row_of(input int way, input logic [LineW-1:0] line);
    return int'(full_index(way, line)) % Rows;
  endfunction

  // Way that holds the line, way 0 first, or -1
  function automatic int way_of(input logic [LineW-1:0] line);
    for (int w = 0; w < Ways; w++) begin
      model_entry_t entry;
      entry = table_model[w][row_of(w, line)];
      if (entry.valid && (entry.tag == tag_of(w, line))) return w;
    end
    return -1;
  endfunction

  // Invalid way first, way 0 first, then the way trained longer ago, way 1 on a tie
  function automatic int victim_of(input logic [LineW-1:0] line);
    model_entry_t first;
    model_entry_t second;
    logic [StampW-1:0] age0;
    logic [StampW-1:0] age1;
    first  = table_model[0][row_of(0, line)];
    second = table_model[1][row_of(1, line)];
    if (!first.valid) return 0;
    if (!second.valid) return 1;
    age0 = count_model - first.stamp;
    age1 = count_model - second.stamp;
    return (age0 > age1) ? 0 : 1;
  endfunction

  // Line with the given way-0 index and tag and bits 45:32 of another. Removing the tag's part
  // leaves x ^ (x >> 5) of the low 11 bits, which x ^ (x >> 5) ^ (x >> 10) undoes.
  function automatic logic [LineW-1:0] line_of_index0(input logic [LineW-1:0] high,
                                                      input logic [IndexW-1:0] index,
                                                      input logic [TagW-1:0] tag);
    logic [IndexW-1:0] folded;
    logic [IndexW-1:0] low;
    folded = index ^ tag[10:0] ^ {1'b0, tag[20:11]} ^ {tag[4:0], 6'b0};
    low = folded ^ (folded >> 5) ^ (folded >> 10);
    return {high[LineW-1:32], tag, low};
  endfunction

  // Line with the given hash, from the inverse of the odd multiplier by Newton steps
  function automatic logic [LineW-1:0] line_of_hash(input logic [31:0] hash);
    logic [31:0] inverse;
    inverse = Multiplier;
    repeat (5) inverse = inverse * (32'd2 - Multiplier * inverse);
    return LineW'(hash * inverse);
  endfunction

  // The n-th line after the given one (n from 1) that is (share0) or is not on its way-0 row,
  // and likewise for way 1. Lines that share a row of a way and differ in bits 31:0 differ in
  // that way's tag.
  function automatic logic [LineW-1:0] partner(input logic [LineW-1:0] line, input int n,
                                               input bit share0, input bit share1);
    logic [LineW-1:0] other;
    int found;
    found = 0;
    for (int step = 1; step < SearchLimit; step++) begin
      if (share0) begin
        other = line_of_index0(line, index0_of(line), tag_of(0, line) + TagW'(step));
      end else if (share1) begin
        other = {line[LineW-1:32], 32'(line_of_hash({index1_of(line), tag_of(1, line) + TagW'(step)}))};
      end else begin
        other = line + LineW'(step * 32'h10001);
      end
      if (((row_of(0, other) == row_of(0, line)) == share0)
          && ((row_of(1, other) == row_of(1, line)) == share1)) begin
        found++;
        if (found == n) return other;
      end
    end
    $fatal(1, "apf_corr_tb: no partner %0d of %h", n, line);
    return line;
  endfunction

  // Lines on no row of either way of the given line, from a base of their own
  function automatic void fillers(input logic [LineW-1:0] line, input logic [LineW-1:0] base,
                                  input int count, output logic [LineW-1:0] lines[$]);
    logic [LineW-1:0] next;
    lines.delete();
    next = base;
    while (lines.size() < count) begin
      if ((row_of(0, next) != row_of(0, line)) && (row_of(1, next) != row_of(1, line))) begin
        lines.push_back(next);
      end
      next = next + LineW'(65);
    end
  endfunction

  function automatic void model_reset();
    foreach (table_model[w, i]) table_model[w][i] = '{default: 0};
    count_model = '0;
    history_model.delete();
    predictions.delete();
    sweep_until = Rows;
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

    way = way_of(line);
    guess = '{default: 0, fill: FillL2};
    guess.cycle = cycle + ((distance == 1) ? NearLatency : FarLatency);
    guess.hit = way >= 0;
    if (guess.hit) begin
      entry = table_model[way][row_of(way, line)];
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
      way  = way_of(past);
      if (way >= 0) begin
        entry = table_model[way][row_of(way, past)];
        if (entry.succ0 != line) begin
          entry.succ1 = entry.succ0;
          entry.succ1_valid = 1'b1;
          entry.succ0 = line;
        end
      end else begin
        way = victim_of(past);
        entry = '{
            valid: 1'b1,
            tag: tag_of(way, past),
            succ0: line,
            succ1_valid: 1'b0,
            succ1: '0,
            stamp: '0
        };
      end
      entry.stamp = count_model;
      count_model = count_model + 1'b1;
      table_model[way][row_of(way, past)] = entry;
    end
    history_model.push_front(line);
    if (history_model.size() > History) void'(history_model.pop_back());
  endfunction

  function automatic void model_flush();
    prediction_t kept[$];
    sweep_until = cycle + Rows;
    foreach (table_model[w, i]) table_model[w][i] = '{default: 0};
    count_model = '0;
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

  // Lines from the first at the given pitch, one of them skipped whenever both of its rows are
  // taken, so every line kept finds an invalid entry when it is first trained
  function automatic void straddle(input logic [LineW-1:0] first, input int pitch,
                                   output logic [LineW-1:0] lines[$], output int skipped);
    bit taken[Ways][Rows];
    logic [LineW-1:0] line;
    lines.delete();
    skipped = 0;
    foreach (taken[w, i]) taken[w][i] = 1'b0;
    line = first;
    while (lines.size() < Rows) begin
      if (!taken[0][row_of(0, line)]) begin
        taken[0][row_of(0, line)] = 1'b1;
        lines.push_back(line);
      end else if (!taken[1][row_of(1, line)]) begin
        taken[1][row_of(1, line)] = 1'b1;
        lines.push_back(line);
      end else begin
        skipped++;
      end
      line = line + LineW'(pitch);
    end
  endfunction

  // Reads the entries of the given lines at distance 64, which trains nothing in the reduced
  // build and in the full one trains only the line 64 places back, and restores the row
  task automatic probe_lines(input logic [LineW-1:0] lines[$]);
    level_row_t row;
    row = settings.engine[EngCorr].static_row;
    set_static(64, int'(row.degree), row.l2_fill);
    walk(lines);
    settings.engine[EngCorr].static_row = row;
  endtask

  // BACK-TO-BACK HELPERS
  // Cycle watchdog of the back-to-back tests: an engine that stops taking accesses ends the run.
  task automatic wait_exits(input int target);
    int waited;
    waited = 0;
    while (exits < target) begin
      if (waited == int'(DrainLimit)) $fatal(1, "apf_corr_tb: no exit %0d within %0d cycles",
                                             target, DrainLimit);
      waited++;
      @(negedge clk);
    end
  endtask

  function automatic int spacing_of(input int distance);
    return (distance == 0) ? 1 : (distance == 1) ? 2 : 3;
  endfunction

  function automatic void apply_row(input int distance, input int degree);
    settings.engine[EngCorr].enable = distance != 0;
    if (distance != 0) set_static(distance, degree);
  endfunction

  // Sends the lines back to back. Each access takes the next distance in turn, set as soon as
  // the access ahead of it has left, and a distance of 0 disables the engine for that access.
  task automatic paced(input logic [LineW-1:0] lines[$], input int distances[$],
                       input int degree);
    int base;
    int first;
    int span;
    base = exits;
    first = 0;
    span = 0;
    apply_row(distances[0], degree);
    foreach (lines[k]) send(lines[k]);
    for (int k = 1; k < lines.size(); k++) begin
      wait_exits(base + k);
      if (k == 1) first = last_exit;
      span += spacing_of(distances[(k-1)%distances.size()]);
      apply_row(distances[k%distances.size()], degree);
    end
    wait_exits(base + lines.size());
    settings.engine[EngCorr].enable = 1'b1;
    check("accesses leave at the minimum spacing",
          (lines.size() < 2) || (last_exit - first == span));
    drain();
  endtask

  // Sends the lines back to back at one distance and flushes in one cycle, counted from the exit
  // of the access with the given index (stage 0) and taken from the exit of the access ahead
  // of it, so a negative stage falls between the two exits
  task automatic paced_flush(input logic [LineW-1:0] lines[$], input int distance,
                             input int degree, input int index, input int stage);
    int base;
    int target;
    base = exits;
    set_static(distance, degree);
    foreach (lines[k]) send(lines[k]);
    wait_exits(base + index);
    target = last_exit + ((distance == 1) ? 2 : 3) + stage;
    while (cycle < target) @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush = 1'b0;
    drain();
    sweep_wait();
  endtask

  // Two lines share a row of a way exactly when their labels for that way are equal
  function automatic bit rows_as_planned(input logic [LineW-1:0] lines[$], input int rows0[$],
                                         input int rows1[$]);
    foreach (lines[i]) begin
      foreach (lines[j]) begin
        if ((row_of(0, lines[i]) == row_of(0, lines[j])) != (rows0[i] == rows0[j])) return 1'b0;
        if ((row_of(1, lines[i]) == row_of(1, lines[j])) != (rows1[i] == rows1[j])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The first partner of the line, other than the planned lines, that keeps every line on its
  // planned rows. It joins the plan with the given labels.
  function automatic logic [LineW-1:0] planned_partner(
      input logic [LineW-1:0] line, input bit share0, input bit share1, input int row0,
      input int row1, inout logic [LineW-1:0] lines[$], inout int rows0[$], inout int rows1[$]);
    logic [LineW-1:0] other;
    bit fits;
    other = line;
    for (int n = 1; n <= PlanTries; n++) begin
      other = partner(line, n, share0, share1);
      fits = 1'b1;
      foreach (lines[k]) if (lines[k] == other) fits = 1'b0;
      lines.push_back(other);
      rows0.push_back(row0);
      rows1.push_back(row1);
      if (fits && rows_as_planned(lines, rows0, rows1)) return other;
      void'(lines.pop_back());
      void'(rows0.pop_back());
      void'(rows1.pop_back());
    end
    lines.push_back(other);
    rows0.push_back(row0);
    rows1.push_back(row1);
    return other;
  endfunction

  task automatic begin_phase(input string name);
    start(name);
    marked_mismatches = mismatches;
    marked_timing_errors = timing_errors;
    marked_sweep_errors = sweep_errors;
  endtask

  // Burst pushes, exits, the sweep window and sweep drops since begin_phase
  task automatic check_reference(input string name);
    check(name, (mismatches == marked_mismatches) && (timing_errors == marked_timing_errors)
          && (sweep_errors == marked_sweep_errors) && (sweep_drops == expected_drops));
  endtask

  // TESTS
  // Five lines on five rows of each way of the reduced table as well
  localparam logic [LineW-1:0] A = 46'h0123_4567_8;
  localparam logic [LineW-1:0] B = 46'h0222_0000_2;
  localparam logic [LineW-1:0] C = 46'h0333_1111_9;
  localparam logic [LineW-1:0] D = 46'h0444_2223_1;
  localparam logic [LineW-1:0] E = 46'h0555_3334_A;
  localparam logic [LineW-1:0] Boundary8M = 46'h2_0000;  // first line past 8 MiB

  // The training write and the held entries with accesses at the minimum spacing. Every test
  // also compares each burst push with the reference, and keeps its own count of mismatches.
  task automatic back_to_back_tests();
    logic [LineW-1:0] x;
    logic [LineW-1:0] y;
    logic [LineW-1:0] u;
    logic [LineW-1:0] q;
    logic [LineW-1:0] v;
    logic [LineW-1:0] r;
    logic [LineW-1:0] last_row_line;  // on the last row of both ways
    logic [LineW-1:0] edge_line;
    logic [LineW-1:0] neighbour;
    logic [LineW-1:0] lines[$];
    logic [LineW-1:0] expected[$];
    logic [LineW-1:0] plan[$];
    logic [LineW-1:0] successors[$];
    int rows0[$];
    int rows1[$];
    int latency;
    string row_name;

    // X and Y are on both rows of A, U and Q on its way-0 row only, V on its way-1 row only and
    // R on the way-0 row of V alone. The labels name rows, and a partner that would share a row
    // with a line of another label is passed over.
    $display("apf_corr_tb: back-to-back lines");
    plan = '{A, B, C, D, E};
    rows0 = '{1, 2, 3, 4, 5};
    rows1 = '{1, 2, 3, 4, 5};
    x = planned_partner(A, 1'b1, 1'b1, 1, 1, plan, rows0, rows1);
    y = planned_partner(A, 1'b1, 1'b1, 1, 1, plan, rows0, rows1);
    u = planned_partner(A, 1'b1, 1'b0, 1, 9, plan, rows0, rows1);
    q = planned_partner(A, 1'b1, 1'b0, 1, 11, plan, rows0, rows1);
    v = planned_partner(A, 1'b0, 1'b1, 8, 1, plan, rows0, rows1);
    r = planned_partner(v, 1'b1, 1'b0, 8, 10, plan, rows0, rows1);
    check("back-to-back lines on their rows", rows_as_planned(plan, rows0, rows1));

    // Z on row 0 or on the last row of both ways, with two successors off its rows
    for (int tag = 0; tag < int'(SearchLimit); tag++) begin
      last_row_line = line_of_index0('0, IndexW'(LastIndex), TagW'(tag));
      if (index1_of(last_row_line) == IndexW'(LastIndex)) break;
    end
    check("lines on the end rows", (row_of(0, 46'h2_0000_0000) == 0) && (row_of(
          1, 46'h2_0000_0000) == 0) && (row_of(0, last_row_line) == int'(Rows) - 1) && (row_of(
          1, last_row_line) == int'(Rows) - 1));

    // TRAINING ONTO ITS OWN LINE
    // A A B A at distance 1: the second A writes A->A into the entry its own prediction read,
    // and B shifts it to A->B from the entries that access held.
    begin_phase("back to back, M equals P at distance 1");
    paced('{A, A, B, A}, '{1}, 2);
    expect_lines("A A B A predicts B and A", '{B, A});
    probe_lines('{A, B});
    expect_lines("A holds B and A, B holds A", '{B, A, A});
    check_reference("reference, M equals P at distance 1");

    // A A C A B at distance 2 writes A->C and then A->A in the next access. A A B C A writes
    // A->B and A->C in consecutive accesses.
    begin_phase("back to back, M equals P at distance 2");
    paced('{A, A, C, A, B}, '{2}, 2);
    expect_lines("A A C A B predicts C", '{C});
    probe_lines('{A, C});
    expect_lines("A holds A and C, C holds B", '{A, C, B});
    check_reference("reference, M equals P at distance 2");

    begin_phase("back to back, two far writes to one entry");
    paced('{A, A, B, C, A}, '{2}, 2);
    expect_lines("A A B C A predicts C and B", '{C, B});
    probe_lines('{A, B});
    expect_lines("A holds C and B, B holds A", '{C, B, A});
    check_reference("reference, two far writes to one entry");

    // A B A B at distances 1, 2 and 3
    begin_phase("back to back, A B A B at distance 1");
    paced('{A, B, A, B, A}, '{1}, 2);
    expect_lines("A B A B A at distance 1", '{B, A, B});
    check_reference("reference, A B A B at distance 1");

    begin_phase("back to back, A B A B at distance 2");
    paced('{A, B, A, B, A, B}, '{2}, 2);
    expect_lines("A B A B A B at distance 2", '{A, B});
    check_reference("reference, A B A B at distance 2");

    begin_phase("back to back, A B A B at distance 3");
    paced('{A, B, A, B, A, B, A}, '{3}, 2);
    expect_lines("A B A B A B A at distance 3", '{B, A, B});
    check_reference("reference, A B A B at distance 3");

    // SUCCESSOR KEPT AND SHIFTED
    // A->B, A->C (shift), A->B (shift), A->B (kept, so A keeps C as its second successor). At
    // distance 2 C->C is written with C->D as its second successor and is then kept.
    begin_phase("back to back, successors kept and shifted at distance 1");
    paced('{A, B, A, C, A, B, A, B, A}, '{1}, 2);
    expect_lines("A B A C A B A B A", '{B, C, B, A, B, C, A, B, C});
    probe_lines('{A, B, C});
    expect_lines("A keeps C as its second successor", '{B, C, A, A});
    check_reference("reference, successors at distance 1");

    begin_phase("back to back, successors kept and shifted at distance 2");
    paced('{A, C, B, C, A, D, B, C, A, C, B, C, A}, '{2}, 2);
    expect_lines("A C B C A D B C A C B C A", '{B, A, D, C, B, D, C, A, C, D, B});
    probe_lines('{A, B, C, D});
    expect_lines("C keeps D as its second successor", '{B, A, C, D, C});
    check_reference("reference, successors at distance 2");

    // ALLOCATION
    // An invalid way, the older way, and the older way after A's stamp was renewed, at both
    // distances. Each allocation reads the rows that the access before it has just written.
    for (int distance = 1; distance <= 2; distance++) begin
      begin_phase($sformatf("back to back, allocation into the invalid way at distance %0d",
                            distance));
      if (distance == 1) begin
        paced('{B, A, x, C}, '{1}, 2);
      end else begin
        paced('{A, x, B, C}, '{2}, 2);
      end
      expect_lines("no prediction", '{});
      probe_lines('{A, x});
      expected = (distance == 1) ? '{x, C} : '{B, C};
      expect_lines("X beside A in way 1", expected);
      check_reference($sformatf("reference, invalid way at distance %0d", distance));

      begin_phase($sformatf("back to back, the older way replaced at distance %0d", distance));
      if (distance == 1) begin
        paced('{A, x, y, B}, '{1}, 2);
      end else begin
        paced('{A, x, y, B, C}, '{2}, 2);
      end
      expect_lines("no prediction", '{});
      probe_lines('{A, x, y});
      expected = (distance == 1) ? '{y, B} : '{B, C};
      expect_lines("Y replaced A", expected);
      check_reference($sformatf("reference, older way at distance %0d", distance));

      begin_phase($sformatf("back to back, a renewed stamp at distance %0d", distance));
      if (distance == 1) begin
        paced('{A, x, A, y, B}, '{1}, 2);
        expect_lines("A predicts X", '{x});
      end else begin
        paced('{A, x, A, y, B, C}, '{2}, 2);
        expect_lines("no prediction", '{});
      end
      probe_lines('{A, x, y});
      expected = (distance == 1) ? '{y, x, B} : '{B, A, C};
      expect_lines("Y replaced X", expected);
      check_reference($sformatf("reference, renewed stamp at distance %0d", distance));
    end

    // N fillers before A X Y put the stamps of A and X at 254 and 255, or 255 and 0, so X is
    // younger only modulo 256. Only the probes are compared, as fillers of the reduced build can
    // hit each other's entries.
    for (int distance = 1; distance <= 2; distance++) begin
      for (int count = StampPeriod - 2; count <= StampPeriod - 1; count++) begin
        begin_phase($sformatf("back to back, older way across the wrap, %0d fillers, distance %0d",
                              count, distance));
        fillers(A, 46'h0777_0000_0, count, lines);
        lines.push_back(A);
        lines.push_back(x);
        lines.push_back(y);
        lines.push_back(B);
        if (distance == 2) lines.push_back(C);
        paced(lines, '{distance}, 2);
        seen.delete();
        probe_lines('{A, x, y});
        expected = (distance == 1) ? '{y, B} : '{B, C};
        expect_lines("Y replaced A", expected);
        check_reference($sformatf("reference, wrap with %0d fillers at distance %0d", count,
                                  distance));
      end
    end

    // A B, N fillers, X Y. With 253 fillers A's age is 256 and reads 0, with 254 the two ages are
    // equal, and both replace X. With 255 A is older and is replaced. X's write comes from the
    // access right before the one that allocates Y.
    for (int distance = 1; distance <= 2; distance++) begin
      for (int count = StampPeriod - 3; count <= StampPeriod - 1; count++) begin
        begin_phase($sformatf("back to back, tie and wrapped age, %0d fillers, distance %0d",
                              count, distance));
        fillers(A, 46'h0777_0000_0, count, lines);
        expected = '{lines[0]};
        lines.push_front(B);
        lines.push_front(A);
        lines.push_back(x);
        lines.push_back(y);
        lines.push_back(D);
        if (distance == 2) lines.push_back(E);
        paced(lines, '{distance}, 2);
        seen.delete();
        probe_lines('{A, x, y});
        if (count < int'(StampPeriod) - 1) begin
          expected = (distance == 1) ? '{B, D} : '{expected[0], E};
          expect_lines("Y replaced X", expected);
        end else begin
          expected = (distance == 1) ? '{y, D} : '{D, E};
          expect_lines("Y replaced A", expected);
        end
        check_reference($sformatf("reference, tie with %0d fillers at distance %0d", count,
                                  distance));
      end
    end

    // WRITE ONTO THE ROW THAT THE ACCESS READS
    // U's access writes A into way 0 on U's own way-0 row. At distance 1 C's access allocates U
    // from the entries U's access held, at distance 2 C's access allocates Q on that row.
    begin_phase("back to back, write on the way-0 row read, distance 1");
    paced('{E, A, u, C}, '{1}, 2);
    expect_lines("no prediction", '{});
    probe_lines('{A, u});
    expect_lines("U beside A in way 1", '{u, C});
    check_reference("reference, way-0 row at distance 1");

    begin_phase("back to back, write on the way-0 row read, distance 2");
    paced('{E, A, q, u, C}, '{2}, 2);
    expect_lines("no prediction", '{});
    probe_lines('{A, q, u});
    expect_lines("Q beside A in way 1", '{u, C});
    check_reference("reference, way-0 row at distance 2");

    // R and U hold the way-0 rows of V and A. A's access writes V into way 1 on A's own way-1
    // row, and the next allocation on those rows must replace U, the older way, not V.
    begin_phase("back to back, write on the way-1 row read, distance 1");
    set_static(1, 2);
    walk('{r, B, u, D});
    paced('{v, A, C}, '{1}, 2);
    expect_lines("no prediction", '{});
    probe_lines('{u, v, A});
    expect_lines("A replaced U", '{A, C});
    check_reference("reference, way-1 row at distance 1");

    begin_phase("back to back, write on the way-1 row read, distance 2");
    set_static(1, 2);
    walk('{r, B, u, D, E, C});
    paced('{v, y, A, B}, '{2}, 2);
    expect_lines("B predicts U", '{u});
    probe_lines('{u, v, y, A});
    expect_lines("Y replaced U", '{A, B});
    check_reference("reference, way-1 row at distance 2");

    // DISTANCE SWITCHED
    // Distances 1, 2, 1, 2 and 3, 1, 3, 1, so distance-1 writes start from entries held by far
    // accesses, and far reads follow distance-1 writes to the same rows.
    begin_phase("back to back, distances 1 and 2 in turn");
    paced('{y, A, u, v, A, x, A, x, v, x}, '{1, 2}, 2);
    expect_lines("candidates of distances 1 and 2", '{v, u, v, u, A, x, A, v, x});
    probe_lines('{A, x, y, u, q, v, B});
    expect_lines("entries after distances 1 and 2", '{v, u, x, v, x, A});
    check_reference("reference, distances 1 and 2");

    begin_phase("back to back, distances 3 and 1 in turn");
    paced('{v, q, B, y, A, q, u, C, u, x}, '{3, 1}, 2);
    expect_lines("candidates of distances 3 and 1", '{A, C});
    probe_lines('{A, x, y, u, q, v, B});
    expect_lines("entries after distances 3 and 1", '{q, u, x, C, u, q, y});
    check_reference("reference, distances 3 and 1");

    // DISABLE AND FLUSH BETWEEN ACCESSES
    // C is discarded while the training write of the access before it is due. At distance 1 Y
    // then trains X from the entries that X's access held, where X's access has just written A,
    // and at distance 2 D reads X's rows again and must find A there.
    begin_phase("back to back, disabled access at distance 1");
    paced('{E, A, x, C, y}, '{1, 1, 1, 0, 1}, 2);
    expect_lines("no prediction", '{});
    probe_lines('{A, x, y});
    expect_lines("X beside A, C skipped", '{x, y});
    check_reference("reference, disabled access at distance 1");

    begin_phase("back to back, disabled access at distance 2");
    paced('{A, x, B, C, D}, '{2, 2, 2, 0, 2}, 2);
    expect_lines("no prediction", '{});
    probe_lines('{A, x});
    expect_lines("X beside A, C skipped", '{B, D});
    check_reference("reference, disabled access at distance 2");

    // A flush in the cycle after the exit of C (of D at distance 2), and one access behind it,
    // which leaves during the sweep and is dropped. After the sweep C A B (C A D B at distance 2)
    // trains as from reset.
    for (int distance = 1; distance <= 2; distance++) begin
      begin_phase($sformatf("back to back, flush between accesses at distance %0d", distance));
      if (distance == 1) begin
        paced_flush('{A, B, C, D}, 1, 2, 3, -1);
      end else begin
        paced_flush('{A, B, C, D, E}, 2, 2, 4, -2);
      end
      expect_lines("no prediction", '{});
      if (distance == 1) begin
        paced('{C, A, B}, '{1}, 2);
      end else begin
        paced('{C, A, D, B}, '{2}, 2);
      end
      expect_lines("no prediction after the flush", '{});
      probe_lines('{A, B, C, D});
      expected = (distance == 1) ? '{B, A} : '{B, D};
      expect_lines("only the training after the flush", expected);
      check_reference($sformatf("reference, flush between accesses at distance %0d", distance));
    end

    // FLUSH IN EACH STAGE
    // Z on row 0 or on the last row of both ways, W beside it, S and T off its rows. Z's access
    // predicts S and writes W into way 1 on Z's rows. A flush from its exit cycle to its push
    // cycle ends both, and a write that landed after the sweep had passed the row would remain.
    // Stage -1 runs the sequence without a flush.
    for (int end_row = 0; end_row < 2; end_row++) begin
      edge_line = (end_row == 0) ? 46'h2_0000_0000 : last_row_line;
      row_name = (end_row == 0) ? "first" : "last";
      neighbour = partner(edge_line, 1, 1'b1, 1'b1);
      fillers(edge_line, 46'h0888_0000_0, 2, successors);
      for (int distance = 1; distance <= 2; distance++) begin
        latency = (distance == 1) ? NearLatency : FarLatency;
        for (int stage = -1; stage <= latency; stage++) begin
          if (stage < 0) begin
            begin_phase($sformatf("back to back, %s row, distance %0d, no flush", row_name,
                                  distance));
          end else begin
            begin_phase($sformatf("back to back, %s row, distance %0d, flush in stage %0d",
                                  row_name, distance, stage));
          end
          set_static(1, 2);
          walk('{edge_line, successors[0]});
          if (distance == 1) begin
            lines = '{neighbour, edge_line};
          end else begin
            lines = '{neighbour, successors[1], edge_line};
          end
          if (stage < 0) begin
            paced(lines, '{distance}, 2);
            if (distance == 1) begin
              expect_lines("Z predicts S", '{successors[0]});
            end else begin
              expect_lines("Z predicts W and S", '{neighbour, successors[0]});
            end
            probe_lines('{edge_line, neighbour, successors[0]});
            if (distance == 1) begin
              expected = '{successors[0], edge_line, neighbour};
            end else begin
              expected = '{neighbour, successors[0], edge_line, successors[1]};
            end
            expect_lines("W beside Z", expected);
          end else begin
            paced_flush(lines, distance, 2, lines.size() - 1, stage);
            expect_lines("Z's prediction ended", '{});
            probe_lines('{edge_line, neighbour, successors[0]});
            expect_lines("nothing written after the sweep", '{});
          end
          check_reference($sformatf("reference, %s row, distance %0d, stage %0d", row_name,
                                    distance, stage));
        end
      end
    end
  endtask

  initial begin
    logic [LineW-1:0] lines[$];
    logic [LineW-1:0] expected[$];
    logic [LineW-1:0] x;
    logic [LineW-1:0] y;
    logic [LineW-1:0] pool[48];
    logic [LineW-1:0] probe;
    logic [LineW-1:0] last_line;  // on the last row of both ways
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
        12: probe = line_of_hash(32'h001F_FFFF);  // index 0, tag all ones
        13: probe = line_of_hash(32'hFFE0_0000);  // last index, tag 0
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
          ) == 32'h0123_4567) && (index1_of(line_of_hash(32'hFFE0_0000)) == IndexW'(LastIndex)));

    // Way-0 fold: worked examples, and index with tag gives back the line
    $display("apf_corr_tb: index functions");
    check("index0 of 0x600123 is 0x123 ^ 0x009 ^ 0x400 ^ 0x001", (index0_of(46'h60_0123) == 11'h52B
          ) && (tag_of(0, 46'h60_0123) == 21'hC00));
    check("index0 of line 0x20 folds bit 5 onto bit 0", index0_of(46'h20) == 11'h021);
    check("index0 of all ones", index0_of(46'hFFFF_FFFF) == 11'h400);
    check("index1 and tag1 of 0x600123", (index1_of(46'h60_0123) == 11'h32B) && (tag_of(
          1, 46'h60_0123) == 21'h0_784D3));
    hash_errors = 0;
    for (int n = 0; n < 5000; n++) begin
      probe = LineW'({$urandom, $urandom});
      if (line_of_index0(probe, index0_of(probe), tag_of(0, probe)) != probe) hash_errors++;
      if ((index0_of(probe ^ {14'h2AAA, 32'h0}) != index0_of(probe)) || (tag_of(
              0, probe ^ {14'h2AAA, 32'h0}) != tag_of(0, probe))) begin
        hash_errors++;
      end
    end
    check("way-0 index and tag give back bits 31:0 and ignore bits 45:32", hash_errors == 0);
    check("lines 2^32 apart share index and tag in both ways", (index0_of(46'd0) == index0_of(
          46'h1_0000_0000)) && (index1_of(46'd0) == index1_of(46'h1_0000_0000)) && (tag_of(
          0, 46'd0) == tag_of(0, 46'h1_0000_0000)) && (tag_of(1, 46'd0) == tag_of(1, 46'h1_0000_0000)));
    for (int w = 0; w < Ways; w++) begin
      distinct = '{row_of(w, A), row_of(w, B), row_of(w, C), row_of(w, D), row_of(w, E)};
      check($sformatf("A to E take five rows of way %0d", w), distinct.unique().size() == 5);
    end

    // Accesses in the sweep after reset are dropped one a cycle and counted. The busy window is
    // checked in every cycle against cycles 0 to Rows - 1.
    start("sweep after reset", 1'b0);
    set_static(1, 1);
    idle(2);
    send(A);
    send(B);
    for (int k = 0; k < 8; k++) send(C + LineW'(k));
    idle(20);
    check("sweep drops after reset", (sweep_drops == 10) && (expected_drops == 10));
    sweep_wait();
    check("sweep length after reset", last_busy == int'(Rows) - 1);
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

    // A takes way 0. A line on both of its rows, on its way-0 row only or on its way-1 row only
    // then takes the invalid entry left to it, and both keep their successors.
    for (int share = 0; share < 3; share++) begin
      start($sformatf("free entry beside A, rows shared %0d", share));
      set_static(1, 1);
      x = partner(A, 1, share != 2, share != 1);
      check("the partner and A differ in the tags of the rows they share", ((share == 2) || (tag_of(
            0, x) != tag_of(0, A))) && ((share == 1) || (tag_of(1, x) != tag_of(1, A))));
      walk('{A, B, x, C});
      probe_lines('{A, x});
      expect_lines("A and its partner both predict", '{B, C});
    end

    // X and Y are on both rows of A. A takes way 0, X way 1, and Y replaces A, trained longer ago.
    start("the older way is replaced");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    walk('{A, B, x, C, y, D});
    probe_lines('{A, x, y});
    expect_lines("Y replaced A", '{C, D});

    // A's second training write finds B already recorded and still renews A's stamp, so Y
    // replaces X.
    start("a training hit renews the stamp");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    walk('{A, B, x, C, A, B, y, D});
    probe_lines('{A, x, y});
    expect_lines("Y replaced X", '{B, x, B, D});

    // The same at distance 2, where the write of A follows a read of its entries of its own. F and
    // G keep A and X out of the history while the distance changes.
    start("a far training hit renews the stamp");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    fillers(A, 46'h0777_0000_0, 4, lines);
    walk('{A, B, x, C, lines[0], lines[1]});
    set_static(2, 1);
    walk('{A, lines[2], B});
    set_static(1, 1);
    walk('{y, lines[3]});
    probe_lines('{A, x, y});
    expect_lines("Y replaced X after a far write", '{B, x, B, lines[3]});

    // At distance 2: X trains A, Y trains X and E trains Y, which replaces A.
    start("the older way is replaced at distance 2");
    set_static(2, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    walk('{A, B, x, C, y, D, E});
    probe_lines('{A, x, y});
    expect_lines("Y replaced A at distance 2", '{y, E});

    // A is written with stamp 0 and X with stamp 256 after 254 fillers, so the two ages are equal
    // when Y is written and way 1 is replaced although A is older. Fillers of the reduced build
    // can hit each other's entries, so only the probes are compared here.
    start("equal ages replace way 1");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    fillers(A, 46'h0777_0000_0, StampPeriod - 2, lines);
    walk('{A, B});
    foreach (lines[k]) send(lines[k]);
    send(x);
    send(C);
    drain();
    seen.delete();
    walk('{y, D});
    probe_lines('{A, x, y});
    expect_lines("Y replaced X on the tie", '{B, D});

    // X is written 10 writes after A, and Y 256 writes after A. A's age then reads 0, so X is
    // replaced although A is older.
    start("an age of 256 writes reads 0");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    fillers(A, 46'h0777_0000_0, StampPeriod - 4, lines);
    walk('{A, B});
    for (int k = 0; k < 8; k++) send(lines[k]);
    send(x);
    send(C);
    for (int k = 8; k < lines.size(); k++) send(lines[k]);
    send(y);
    send(D);
    drain();
    seen.delete();
    probe_lines('{A, x, y});
    expect_lines("Y replaced X, A's age wrapped", '{B, D});

    // The count T is 0 after a flush as after reset. Only differences of stamps written since the
    // last sweep decide, so its value cannot be seen at the ports, and the tie is repeated after a
    // flush taken at a count of 3.
    start("stamps after a flush");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    fillers(A, 46'h0777_0000_0, StampPeriod - 2, lines);
    walk('{E, D, C, B});
    flush_now();
    sweep_wait();
    walk('{A, B});
    foreach (lines[k]) send(lines[k]);
    send(x);
    send(C);
    drain();
    seen.delete();
    walk('{y, D});
    probe_lines('{A, x, y});
    expect_lines("Y replaced X on the tie after a flush", '{B, D});

    // Back to back at distance 1, the access of P writes A into way 0 on the row that P has just
    // read for its prediction, and C's access must find A there and put P into way 1.
    start("distance 1 back to back, P on the row of the line before");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b0);
    send(E);
    send(A);
    send(x);
    send(C);
    drain();
    probe_lines('{A, x});
    expect_lines("A kept beside P", '{x, C});

    // A is older than X. Back to back, Y's access renews A's stamp and E's access must replace X.
    start("distance 1 back to back, P on both rows of the line before");
    set_static(1, 1);
    x = partner(A, 1, 1'b1, 1'b1);
    y = partner(A, 2, 1'b1, 1'b1);
    walk('{A, B, x, C});
    send(D);
    send(A);
    send(y);
    send(E);
    drain();
    probe_lines('{A, x, y});
    expect_lines("X replaced, A renewed by the access before", '{B, y, E});

    // One access reads and writes one entry: A A B A trains A->A, then A->B from the held read.
    start("prediction and training on one entry");
    set_static(1, 2);
    walk('{A, A, B, A});
    expect_lines("A predicts B then A", '{B, A});

    // Back to back, A's access writes X into way 1 on A's row and C's access then hits A in way 0.
    // Only way 0 may be written, so X is kept.
    start("distance 1 back to back, one written way");
    set_static(1, 2);
    x = partner(A, 1, 1'b1, 1'b1);
    walk('{A, B});
    send(x);
    send(A);
    send(C);
    drain();
    walk('{A, x});
    expect_lines("the write of one way keeps the other", '{B, C, B, A});

    // X is on the last row of both ways and line 2^32 on row 0 with line 0's tags, so the two are
    // one line. Z shares both rows 0 with other tags.
    start("last row and row 0");
    set_static(1, 1);
    for (int tag = 0; tag < int'(SearchLimit); tag++) begin
      x = line_of_index0('0, IndexW'(LastIndex), TagW'(tag));
      if (index1_of(x) == IndexW'(LastIndex)) break;
    end
    last_line = x;
    y = 46'h1_0000_0000;
    probe = partner(46'h2_0000_0000, 1, 1'b1, 1'b1);
    check("lines on the last row and row 0", (row_of(0, x) == int'(Rows) - 1) && (row_of(
          1, x) == int'(Rows) - 1) && (row_of(0, probe) == 0) && (row_of(1, probe) == 0) && (tag_of(
          0, probe) != tag_of(0, 46'd0)));
    walk('{x, y, B});
    walk('{46'd0});
    walk('{probe});
    walk('{x, y});
    expect_lines("line 0 is line 2^32", '{B, y, probe});

    // Lines that straddle 8 MiB predict every successor on the second pass. A line whose rows are
    // both taken is skipped, about one in nine at the full size, where the two halves of the run
    // share the way-0 rows.
    start("8 MiB straddle");
    set_static(1, 1);
    straddle(Boundary8M - LineW'(Rows / 2), 1, lines, run);
    $display("apf_corr_tb: %0d lines skipped", run);
    check("the run straddles 8 MiB", (lines[0] < Boundary8M) && (lines[$] >= Boundary8M));
    foreach (lines[k]) send(lines[k]);
    expect_lines("first pass", '{});
    foreach (lines[k]) send(lines[k]);
    expected = lines[1:$];
    expected.push_back(lines[0]);
    expect_lines("second pass predicts every node", expected);

    // A 4 KiB pitch, which way 1 spreads
    if (Rows == 2048) begin
      start("8 MiB straddle at a 4 KiB pitch");
      set_static(1, 1);
      straddle(Boundary8M - LineW'(64 * 1024), 64, lines, run);
      check("a run at a 4 KiB pitch fits", run == 0);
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
    // Every fourth line is random, the next shares one or both of its rows, the next is an alias
    // of one of the two and the last shares both rows with line 0, with the line on the last rows
    // or with the random line. With 30,000 accesses the count T wraps many times.
    for (int k = 0; k < 48; k++) begin
      case (k % 4)
        0: pool[k] = LineW'({$urandom, $urandom});
        1: begin
          run = int'($urandom % 3);
          pool[k] = partner(pool[k-1], 1 + int'($urandom % 3), run != 2, run != 1);
        end
        2: pool[k] = alias_of(pool[k-(1+$urandom%2)]);
        default: begin
          run = int'($urandom % 3);
          probe = (run == 0) ? {LineW'($urandom) << 32} : (run == 1) ? last_line : pool[k-3];
          pool[k] = partner(probe, 1 + int'($urandom % 3), 1'b1, 1'b1);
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

    back_to_back_tests();

    $display("apf_corr_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_corr_tb: failures");
    $finish;
  end

endmodule
