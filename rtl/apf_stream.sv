// Stream engine with fully associative trackers fed by its intake FIFO.
module apf_stream
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // INTAKE
    input  logic intake_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine reads only its own fields out of the shared access, settings, commands and levels.
    input  obs_t intake_i,
    output logic intake_ready_o,

    // SETTINGS
    input settings_t                                   settings_i,
    input cmd_t                                        cmd_i,
    input logic      [1:0][NumEngines-1:0][LevelW-1:0] level_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        tick_i,

    // CANDIDATES
    output logic          cand_valid_o,
    output cand_t         cand_o,
    input  logic          cand_ready_i,
    output burst_events_t events_o
);

  // GEOMETRY
  localparam int unsigned Trackers = Cfg.StreamTrackers;
  localparam int unsigned OffsetW = 21 - LineOffW;  // line offset inside a 2 MiB region
  localparam int unsigned PageW = 12 - LineOffW;  // line offset inside a 4 KiB page
  localparam int unsigned KeyW = LineW - OffsetW;
  localparam int unsigned AgePairs = Trackers * (Trackers - 1) / 2;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam logic signed [StrideW-1:0] LineStep = StrideW'(1 << LineOffW);
  localparam int unsigned SumW = AheadW + 2;  // signed ahead minus a gap of up to 127 lines

  // TYPES
  typedef enum logic [1:0] {
    DirNone = 2'd0,
    DirUp   = 2'd1,
    DirDown = 2'd2
  } dir_e;

  typedef struct packed {
    logic               region_2m;
    logic [KeyW-1:0]    key;        // line bits above the 2 MiB offset
    logic [OffsetW-1:0] last;       // also holds the page of a 4 KiB tracker
    dir_e               dir;
    logic [ConfW-1:0]   conf;
    logic               active;
    logic [AheadW-1:0]  ahead;      // head minus last in the direction, in lines
  } tracker_t;

  // Lines from the access to the region end, capped at the distance, and the first burst of a
  // tracker that has just taken that direction
  typedef struct packed {
    logic [AheadW-1:0] reach;
    logic              open;
    logic [AheadW-1:0] first_final;
  } side_t;

  typedef struct packed {
    logic [LineW-1:0]        line;
    logic                    region_2m;
    logic [DistW-1:0]        window;
    logic [ConfW-1:0]        confirmations;
    level_row_t              row;
    logic                    sampled;            // adaptive at level 0
    logic [SampleShiftW-1:0] level0_shift;
    logic [ConfW-1:0]        l2_fill_threshold;
    side_t                   up;
    side_t                   down;
  } access_t;

  // One access against one tracker's last line
  typedef struct packed {
    logic              region;     // valid, same size and same region
    logic              in_window;  // region and within the window
    logic              in_span;    // region and beyond last up to head, active bit not applied
    logic              above;
    logic              below;
    logic [AheadW-1:0] distance;   // |L - last| in lines, saturated
  } probe_t;

  // The access applied to one tracker that already has a direction
  typedef struct packed {
    logic              above;
    logic              below;
    logic [AheadW-1:0] ahead;        // after the access, before the burst
    logic              open;         // ahead is short of the reach, so a burst is due
    logic [AheadW-1:0] ahead_final;  // after a burst
  } outcome_t;

  typedef struct packed {
    logic [LineW-1:0]  line;
    logic              down;
    logic [AheadW-1:0] ahead;        // before the burst
    logic [AheadW-1:0] ahead_final;  // after the burst
    logic              region_2m;
    logic [ConfW-1:0]  conf;
    fill_e             fill;
  } launch_t;

  // FUNCTIONS
  function automatic int unsigned age_bit(input int unsigned older, input int unsigned younger);
    return older * Trackers - (older * (older + 1)) / 2 + (younger - older - 1);
  endfunction

  // Lowest set bit as a one-hot vector. The prefix OR is built in log2(Trackers) levels, because a
  // linear scan over the trackers sits on the stage-2 select path.
  function automatic logic [Trackers-1:0] lowest(input logic [Trackers-1:0] bits);
    logic [Trackers-1:0] below;
    below = bits << 1;
    for (int span = 1; span < Trackers; span = span * 2) below = below | (below << span);
    return bits & ~below;
  endfunction

  function automatic side_t side(input logic [OffsetW-1:0] room, input logic [DistW-1:0] distance,
                                 input logic [DegW-1:0] degree);
    side_t result;
    result.reach = AheadW'(distance);
    if ((room[OffsetW-1:AheadW] == '0) && (room[AheadW-1:0] < AheadW'(distance))) begin
      result.reach = room[AheadW-1:0];
    end
    result.open = (result.reach != '0) && (degree != '0);
    result.first_final = (AheadW'(degree) < result.reach) ? AheadW'(degree) : result.reach;
    return result;
  endfunction

  function automatic probe_t probe(
      input logic [LineW-1:0] line, input logic line_2m, input logic [DistW-1:0] window,
      input logic valid, input logic region_2m, input logic [KeyW-1:0] key,
      input logic [OffsetW-1:0] last, input dir_e dir, input logic [AheadW-1:0] ahead);
    probe_t result;
    logic [OffsetW-1:0] offset;
    logic [OffsetW:0] up;
    logic [OffsetW:0] down;
    logic [OffsetW-1:0] magnitude;
    logic bounded;
    logic toward;
    offset = line[OffsetW-1:0];
    up = {1'b0, offset} - {1'b0, last};
    down = {1'b0, last} - {1'b0, offset};
    result.region = valid && (region_2m == line_2m) && (key == line[LineW-1:OffsetW])
        && (region_2m || (offset[OffsetW-1:PageW] == last[OffsetW-1:PageW]));
    result.above = down[OffsetW];
    result.below = up[OffsetW];
    magnitude = result.below ? down[OffsetW-1:0] : up[OffsetW-1:0];
    bounded = magnitude[OffsetW-1:AheadW] == '0;
    result.distance = bounded ? magnitude[AheadW-1:0] : '1;
    toward = ((dir == DirUp) && result.above) || ((dir == DirDown) && result.below);
    result.in_window = result.region && bounded && (magnitude[AheadW-1:0] <= AheadW'(window));
    result.in_span = result.region && toward && bounded && (magnitude[AheadW-1:0] <= ahead);
    return result;
  endfunction

  // The distance and room terms are folded into one reach from the access, so only the ahead
  // arithmetic depends on the tracker.
  function automatic outcome_t outcome(
      input logic above, input logic below, input logic [AheadW-1:0] distance,
      input logic [AheadW-1:0] ahead, input logic [AheadW-1:0] reach,
      input logic [DegW-1:0] degree);
    outcome_t result;
    logic [AheadW:0] extended;
    result.above = above;
    result.below = below;
    result.ahead = (ahead > distance) ? ahead - distance : '0;
    result.open = (result.ahead < reach) && (degree != '0);
    extended = {1'b0, result.ahead} + (AheadW + 1)'(degree);
    result.ahead_final = result.ahead;
    if (result.open) begin
      result.ahead_final = (extended < {1'b0, reach}) ? extended[AheadW-1:0] : reach;
    end
    return result;
  endfunction

  // The same outcome for a tracker compared in stage 1. It is only read when the access lies ahead
  // of last in the tracker's direction, so the gap is taken in that direction, and every sum starts
  // from the operands so that no subtract feeds another.
  function automatic outcome_t outcome_ahead(
      input logic [OffsetW-1:0] offset, input logic [OffsetW-1:0] last, input dir_e dir,
      input logic above, input logic below, input logic [AheadW-1:0] ahead,
      input logic [AheadW-1:0] reach, input logic [DegW-1:0] degree);
    outcome_t result;
    logic [OffsetW:0] gap;
    logic [SumW-1:0] toward;
    logic [SumW-1:0] away;
    logic [SumW-1:0] left;  // ahead minus gap
    logic [AheadW-1:0] left_degree;
    logic [SumW-1:0] left_reach;
    logic [SumW-1:0] left_both;
    logic positive;
    logic short;
    logic [AheadW-1:0] extended;
    gap = (dir == DirDown) ? {1'b0, last} - {1'b0, offset} : {1'b0, offset} - {1'b0, last};
    toward = SumW'((dir == DirDown) ? offset : last);
    away = SumW'((dir == DirDown) ? last : offset);
    left = SumW'(ahead) + toward - away;
    left_degree = AheadW'(SumW'(ahead) + toward - away + SumW'(degree));
    left_reach = SumW'(ahead) + toward - away - SumW'(reach);
    left_both = SumW'(ahead) + toward - away + SumW'(degree) - SumW'(reach);
    positive = (gap < (OffsetW + 1)'(1 << AheadW)) && !left[SumW-1] && (left != '0);

    result.above = above;
    result.below = below;
    result.ahead = positive ? left[AheadW-1:0] : '0;
    result.open = (positive ? left_reach[SumW-1] : (reach != '0)) && (degree != '0);
    short = positive ? left_both[SumW-1] : (AheadW'(degree) < reach);
    extended = positive ? left_degree : AheadW'(degree);
    result.ahead_final = result.ahead;
    if (result.open) result.ahead_final = short ? extended : reach;
    return result;
  endfunction

  // TRACKERS
  logic [Trackers-1:0] valid_q;
  tracker_t [Trackers-1:0] tracker_q;
  logic [AgePairs-1:0] older_q;  // bit (a, b) with a < b is set when a was used less recently

  // STAGE 0: POP
  // Every access is taken with the settings in force in its pop cycle.
  logic taken_s0;
  access_t access_s0;

  assign intake_ready_o = 1'b1;
  assign taken_s0 = intake_valid_i && settings_i.engine[EngStream].enable;

  always_comb begin : p_access
    logic adaptive;
    logic [LevelW-1:0] level;
    logic [OffsetW-1:0] offset;
    logic [OffsetW-1:0] room_up;
    logic [OffsetW-1:0] room_down;
    adaptive = settings_i.engine[EngStream].adaptive;
    level = level_i[intake_i.gen][EngStream];
    access_s0.line = line_of(intake_i.addr);
    access_s0.region_2m = settings_i.region_2m && intake_i.large_page;
    access_s0.window = settings_i.stream_window;
    access_s0.confirmations = settings_i.stream_confirmations;
    access_s0.row = row_of(settings_i.engine[EngStream], level);
    access_s0.sampled = adaptive && (level == '0);
    access_s0.level0_shift = settings_i.level0_shift;
    access_s0.l2_fill_threshold = settings_i.l2_fill_threshold;

    offset = access_s0.line[OffsetW-1:0];
    room_up = access_s0.region_2m ? ~offset : {{(OffsetW - PageW) {1'b0}}, ~offset[PageW-1:0]};
    room_down = access_s0.region_2m ? offset : {{(OffsetW - PageW) {1'b0}}, offset[PageW-1:0]};
    access_s0.up = side(room_up, access_s0.row.distance, access_s0.row.degree);
    access_s0.down = side(room_down, access_s0.row.distance, access_s0.row.degree);
  end

  logic valid_s1_q;
  access_t access_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage0_control
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= taken_s0;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage0_data
    if (taken_s0) access_s1_q <= access_s0;
  end

  // STAGE 1: TRACKER COMPARE
  // The tracker written by the access in stage 2 is compared here with its old contents. Stage 2
  // corrects that one entry from the comparison of the two accesses made beside the CAM.
  logic valid_s2_q;
  access_t access_s2_q;
  logic [Trackers-1:0] window_s1;
  logic [Trackers-1:0] span_s1;
  outcome_t [Trackers-1:0] outcome_s1;
  probe_t pair_s1;

  always_comb begin : p_compare
    for (int t = 0; t < Trackers; t++) begin
      // Only the match terms and the direction bits of the probe are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      probe_t relation;
      /* verilator lint_on UNUSEDSIGNAL */
      relation = probe(
        access_s1_q.line,
        access_s1_q.region_2m,
        access_s1_q.window,
        valid_q[t],
        tracker_q[t].region_2m,
        tracker_q[t].key,
        tracker_q[t].last,
        tracker_q[t].dir,
        tracker_q[t].ahead
      );
      window_s1[t] = relation.in_window;
      span_s1[t] = relation.in_span;
      outcome_s1[t] = outcome_ahead(
        access_s1_q.line[OffsetW-1:0],
        tracker_q[t].last,
        tracker_q[t].dir,
        relation.above,
        relation.below,
        tracker_q[t].ahead,
        (tracker_q[t].dir == DirDown) ? access_s1_q.down.reach : access_s1_q.up.reach,
        access_s1_q.row.degree
      );
    end
    pair_s1 = probe(
      access_s1_q.line,
      access_s1_q.region_2m,
      access_s1_q.window,
      valid_s2_q,
      access_s2_q.region_2m,
      access_s2_q.line[LineW-1:OffsetW],
      access_s2_q.line[OffsetW-1:0],
      DirNone,
      '0
    );
  end

  logic [Trackers-1:0] window_q;
  logic [Trackers-1:0] span_q;
  outcome_t [Trackers-1:0] outcome_q;
  // The two accesses are compared without a direction, so the span bit is rebuilt in stage 2.
  /* verilator lint_off UNUSEDSIGNAL */
  probe_t pair_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage1_control
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage1_data
    if (valid_s1_q) begin
      access_s2_q <= access_s1_q;
      window_q <= window_s1;
      span_q <= span_s1;
      outcome_q <= outcome_s1;
      pair_q <= pair_s1;
    end
  end

  // STAGE 2: FORWARDING
  logic fix_valid_q;  // the previous access moved the last line of this tracker
  logic [Trackers-1:0] fix_tracker_q;
  dir_e fix_dir_q;
  logic [AheadW-1:0] fix_ahead_q;
  logic pair_window;
  logic pair_span;
  outcome_t pair_outcome;

  always_comb begin : p_forward
    logic toward;
    toward = ((fix_dir_q == DirUp) && pair_q.above) || ((fix_dir_q == DirDown) && pair_q.below);
    pair_window = pair_q.in_window;
    pair_span = pair_q.region && toward && (pair_q.distance <= fix_ahead_q);
    pair_outcome = outcome(
      pair_q.above,
      pair_q.below,
      pair_q.distance,
      fix_ahead_q,
      (fix_dir_q == DirDown) ? access_s2_q.down.reach : access_s2_q.up.reach,
      access_s2_q.row.degree
    );
  end

  // STAGE 2: SELECT
  // Only the forwarded tracker's match arrives late, so the pick and its read are made both ways
  // from the early matches and the late bit selects between them.
  logic [Trackers-1:0] forwarded;
  logic [Trackers-1:0] early;
  logic late;
  logic [Trackers-1:0] victim;
  logic [Trackers-1:0] chosen_early;
  logic [Trackers-1:0] chosen_late;
  logic [Trackers-1:0] chosen;
  logic hit;
  dir_e prior_dir;
  logic [ConfW-1:0] prior_conf;
  logic prior_active;
  outcome_t picked;

  assign forwarded = fix_valid_q ? fix_tracker_q : '0;

  always_comb begin : p_select
    logic forwarded_active;
    dir_e [1:0] dir_way;
    logic [1:0][ConfW-1:0] conf_way;
    logic [1:0] active_way;
    outcome_t [1:0] stored_way;
    forwarded_active = 1'b0;
    for (int t = 0; t < Trackers; t++) begin
      early[t] = !forwarded[t] && (window_q[t] || (tracker_q[t].active && span_q[t]));
      forwarded_active = forwarded_active || (forwarded[t] && tracker_q[t].active);
    end
    late = fix_valid_q && (pair_window || (forwarded_active && pair_span));
    hit  = late || (|early);

    for (int v = 0; v < Trackers; v++) begin
      victim[v] = 1'b1;
      for (int u = 0; u < Trackers; u++) begin
        if (u < v) victim[v] = victim[v] && !older_q[age_bit(u, v)];
        if (u > v) victim[v] = victim[v] && older_q[age_bit(v, u)];
      end
    end

    if (|early) begin
      chosen_early = lowest(early);
    end else if (!(&valid_q)) begin
      chosen_early = lowest(~valid_q);
    end else begin
      chosen_early = victim;
    end
    chosen_late = lowest(early | forwarded);
    chosen = late ? chosen_late : chosen_early;

    dir_way = '0;
    conf_way = '0;
    active_way = '0;
    stored_way = '0;
    for (int t = 0; t < Trackers; t++) begin
      if (chosen_early[t]) begin
        dir_way[0] = dir_e'(dir_way[0] | tracker_q[t].dir);
        conf_way[0] = conf_way[0] | tracker_q[t].conf;
        active_way[0] = active_way[0] | tracker_q[t].active;
        stored_way[0] = stored_way[0] | outcome_q[t];
      end
      if (chosen_late[t]) begin
        dir_way[1] = dir_e'(dir_way[1] | tracker_q[t].dir);
        conf_way[1] = conf_way[1] | tracker_q[t].conf;
        active_way[1] = active_way[1] | tracker_q[t].active;
        stored_way[1] = stored_way[1] | outcome_q[t];
      end
    end
    if (|(chosen_late & forwarded)) stored_way[1] = pair_outcome;

    prior_dir = dir_way[late];
    prior_conf = conf_way[late];
    prior_active = active_way[late];
    picked = stored_way[late];
  end

  // STAGE 2: UPDATE
  logic taken_s2;
  logic moved;
  logic advanced;
  logic behind;
  dir_e next_dir;
  logic [ConfW-1:0] next_conf;
  logic next_active;
  logic [AheadW-1:0] ahead;
  logic [AheadW-1:0] ahead_full;
  logic open;
  logic wants;
  logic suppress;
  logic issue;
  logic [AheadW-1:0] ahead_final;
  logic [SampleW-1:0] sample_q;
  logic [SampleW-1:0] sample_next;
  logic push_d;
  launch_t launch_d;

  assign taken_s2 = valid_s2_q;

  always_comb begin : p_update
    logic [SampleW-1:0] mask;
    behind = ((prior_dir == DirUp) && picked.below) || ((prior_dir == DirDown) && picked.above);
    advanced = hit && (picked.above || picked.below) && !behind;
    moved = advanced || !hit;

    next_dir = prior_dir;
    next_conf = prior_conf;
    ahead = picked.ahead;
    ahead_full = picked.ahead_final;
    open = picked.open;
    if (!hit) begin
      next_dir  = DirNone;
      next_conf = '0;
      ahead     = '0;
      open      = 1'b0;
    end else if (advanced && (prior_dir == DirNone)) begin
      next_dir   = picked.above ? DirUp : DirDown;
      next_conf  = ConfW'(1);
      ahead      = '0;
      ahead_full = picked.above ? access_s2_q.up.first_final : access_s2_q.down.first_final;
      open       = picked.above ? access_s2_q.up.open : access_s2_q.down.open;
    end else if (advanced) begin
      next_conf = (prior_conf == '1) ? prior_conf : prior_conf + 1'b1;
    end
    next_active = hit && (prior_active || (next_conf >= access_s2_q.confirmations));

    wants = advanced && next_active && open;
    mask = ~({SampleW{1'b1}} << access_s2_q.level0_shift);
    suppress = access_s2_q.sampled && (sample_q != '0);
    sample_next = sample_q;
    if (taken_s2 && wants && access_s2_q.sampled) sample_next = (sample_q + 1'b1) & mask;
    issue = wants && !suppress;
    ahead_final = issue ? ahead_full : ahead;

    push_d = taken_s2 && issue;
    launch_d.line = access_s2_q.line;
    launch_d.down = next_dir == DirDown;
    launch_d.ahead = ahead;
    launch_d.ahead_final = ahead_final;
    launch_d.region_2m = access_s2_q.region_2m;
    launch_d.conf = next_conf;
    launch_d.fill = (access_s2_q.row.l2_fill && (next_conf >= access_s2_q.l2_fill_threshold))
        ? FillL2 : FillLlc;
  end

  // STAGE 2: TRACKER WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_trackers_control
    if (!rst_ni) begin
      valid_q <= '0;
      sample_q <= '0;
      fix_valid_q <= 1'b0;
      fix_tracker_q <= '0;
      fix_dir_q <= DirNone;
      fix_ahead_q <= '0;
    end else begin
      if (taken_s2) valid_q <= valid_q | chosen;
      sample_q <= sample_next;
      fix_valid_q <= taken_s2 && moved;
      fix_tracker_q <= chosen;
      fix_dir_q <= next_dir;
      fix_ahead_q <= ahead_final;
    end
  end

  // Region and key change only on an allocation, and last, direction, confidence and ahead only
  // when last moves, so the tracker is written field by field without reading it back.
  always_ff @(posedge clk_i) begin : p_trackers_data
    for (int t = 0; t < Trackers; t++) begin
      if (taken_s2 && chosen[t]) begin
        if (!hit) begin
          tracker_q[t].region_2m <= access_s2_q.region_2m;
          tracker_q[t].key <= access_s2_q.line[LineW-1:OffsetW];
        end
        if (moved) begin
          tracker_q[t].last  <= access_s2_q.line[OffsetW-1:0];
          tracker_q[t].dir   <= next_dir;
          tracker_q[t].conf  <= next_conf;
          tracker_q[t].ahead <= ahead_final;
        end
        tracker_q[t].active <= next_active;
      end
    end
  end

  // The used tracker becomes younger than every other one.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lru
    if (!rst_ni) begin
      older_q <= '1;
    end else if (taken_s2) begin
      for (int a = 0; a < Trackers; a++) begin
        for (int b = a + 1; b < Trackers; b++) begin
          if (chosen[a]) older_q[age_bit(a, b)] <= 1'b0;
          if (chosen[b]) older_q[age_bit(a, b)] <= 1'b1;
        end
      end
    end
  end

  // STAGE 3: FIRST LINE
  logic push_q;
  launch_t launch_q;
  burst_t burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2_control
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage2_data
    if (push_d) launch_q <= launch_d;
  end

  // The head stays inside the region, so the first line is an add on the region offset only.
  always_comb begin : p_burst
    logic [OffsetW-1:0] first;
    logic [OffsetW-1:0] ahead_wide;
    ahead_wide = OffsetW'(launch_q.ahead);
    first = launch_q.line[OffsetW-1:0] + (launch_q.down ? ~ahead_wide : ahead_wide)
        + OffsetW'(!launch_q.down);
    burst.addr = {launch_q.line[LineW-1:OffsetW], first, {LineOffW{1'b0}}};
    burst.step = launch_q.down ? -LineStep : LineStep;
    burst.count = DegW'(launch_q.ahead_final - launch_q.ahead);
    burst.trigger_line = launch_q.line;
    burst.region_2m = launch_q.region_2m;
    burst.conf = launch_q.conf;
    burst.fill = launch_q.fill;
    burst.source = EngStream;
  end

  // BURST FIFO
  logic dropped;

  apf_burst #(
      .Depth    (Cfg.BurstDepth),
      .NumWrites(1)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (settings_i.engine[EngStream].enable),
      .flush_i     (cmd_i.flush),
      .tick_i      (tick_i),
      .age_limit_i (settings_i.age_limit),
      .push_i      (push_q),
      .burst_i     (burst),
      .cand_valid_o(cand_valid_o),
      .cand_o      (cand_o),
      .cand_ready_i(cand_ready_i),
      .drop_o      (dropped),
      .age_out_o   (events_o.burst_age_out)
  );

  assign events_o.burst_drop = 2'(dropped);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_geometry : assert (Trackers >= 2);
  end

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_ready_o);

  a_settings_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_s0 |->
                   (settings_i.stream_window inside {[1 : MaxDistance]})
                   && (settings_i.stream_confirmations != '0));

  a_chosen_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_s2 |-> $onehot(chosen));

  a_victim_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(victim));

  // Ranks from the age matrix must be a permutation of 0 .. Trackers-1.
  logic [Trackers-1:0] rank_seen;

  always_comb begin : p_rank
    rank_seen = '0;
    for (int t = 0; t < Trackers; t++) begin
      int rank;
      rank = 0;
      for (int u = 0; u < Trackers; u++) begin
        if ((u < t) && older_q[age_bit(u, t)]) rank++;
        if ((u > t) && !older_q[age_bit(t, u)]) rank++;
      end
      rank_seen[rank] = 1'b1;
    end
  end

  a_lru_permutation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &rank_seen);

  for (genvar t = 0; t < Trackers; t++) begin : g_tracker_checks
    logic [OffsetW:0] head;
    logic [OffsetW:0] first;
    logic [OffsetW:0] final_line;
    assign head = (tracker_q[t].dir == DirDown)
        ? {1'b0, tracker_q[t].last} - (OffsetW + 1)'(tracker_q[t].ahead)
        : {1'b0, tracker_q[t].last} + (OffsetW + 1)'(tracker_q[t].ahead);
    assign first = tracker_q[t].region_2m ? '0 : {1'b0, tracker_q[t].last[OffsetW-1:PageW], {PageW{1'b0}}};
    assign final_line = tracker_q[t].region_2m ? {1'b0, {OffsetW{1'b1}}}
        : {1'b0, tracker_q[t].last[OffsetW-1:PageW], {PageW{1'b1}}};

    a_direction :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[t] |->
                     (tracker_q[t].dir != 2'd3) && ((tracker_q[t].dir == DirNone) == (tracker_q[t].conf == '0)));

    a_active_direction :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[t] && tracker_q[t].active |->
                     tracker_q[t].dir != DirNone);

    a_head_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[t] |->
                     (tracker_q[t].ahead <= AheadW'(MaxDistance))
                     && ((tracker_q[t].dir != DirNone) || (tracker_q[t].ahead == '0)));

    a_head_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[t] && tracker_q[t].active |->
                     (head >= first) && (head <= final_line));
  end

  // The corrected match vector equals a compare against the trackers as they are now, so the
  // forwarding is exact. In particular an allocation never duplicates a tracker's region and last.
  logic [Trackers-1:0] match_now;

  always_comb begin : p_match_now
    for (int t = 0; t < Trackers; t++) begin
      // Only the two match terms of the probe are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      probe_t now;
      /* verilator lint_on UNUSEDSIGNAL */
      now = probe(
        access_s2_q.line,
        access_s2_q.region_2m,
        access_s2_q.window,
        valid_q[t],
        tracker_q[t].region_2m,
        tracker_q[t].key,
        tracker_q[t].last,
        tracker_q[t].dir,
        tracker_q[t].ahead
      );
      match_now[t] = now.in_window || (tracker_q[t].active && now.in_span);
    end
  end

  a_forwarding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_s2 |->
                   (early | (late ? forwarded : '0)) == match_now);

  a_lowest_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_s2 && hit |-> chosen == lowest(
      match_now
  ));

  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_s2 && !hit |-> !(|match_now));

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |->
                   (burst.count != '0) && (burst.count <= DegW'(MaxDegree))
                   && (launch_q.ahead_final <= AheadW'(MaxDistance)));

  logic [LineW-1:0] burst_end;

  assign burst_end = launch_q.down ? line_of(
      burst.addr
  ) - LineW'(burst.count - 1'b1) : line_of(
      burst.addr
  ) + LineW'(burst.count - 1'b1);

  a_burst_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> same_region(
      line_of(burst.addr), burst.trigger_line, burst.region_2m
  ) && same_region(
      burst_end, burst.trigger_line, burst.region_2m
  ));

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cand_valid_o, events_o}));
`endif

endmodule
