// Feedback controller that counts port events per epoch and sets the engine levels.
module apf_feedback
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type FeedbackT = feedback_t
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  obs_t         [  NumLanes-1:0]                             lanes_s0_i,
    input  logic         [  NumLanes-1:0]                             epoch_end_i,
    input  logic                                                      issue_fire_i,
    input  engine_e                                                   issue_source_i,
    input  fill_e                                                     issue_fill_i,
    input  FeedbackT                                                  feedback_i,
    input  logic         [     MeshW-1:0]                             mesh_load_i,
    input  settings_t                                                 settings_i,
    output logic         [           1:0][NumEngines-1:0][LevelW-1:0] level_o,
    output logic         [NumEngines-1:0][    LevelW-1:0]             level_status_o,
    output epoch_stats_t                                              epoch_stats_o,
    output fb_events_t                                                events_o
);

  localparam int unsigned ProductW = EpochCountW + FracW;
  localparam int unsigned LaneCountW = $clog2(NumLanes + 1);
  localparam logic [LevelW-1:0] TopLevel = LevelW'(NumLevels - 1);
  localparam int unsigned MaxBackoff = 5;
  localparam int unsigned BackoffW = $clog2(MaxBackoff + 1);
  localparam int unsigned MaxFloorCount = 2 << MaxBackoff;  // longest wait at level 0
  localparam int unsigned FloorCountW = $clog2(MaxFloorCount + 1);

  typedef logic [EpochCountW-1:0] count_t;
  typedef logic [ProductW-1:0] product_t;

  function automatic count_t add_saturate(input count_t count, input logic [LaneCountW-1:0] step);
    logic [EpochCountW:0] sum;
    sum = {1'b0, count} + (EpochCountW + 1)'(step);
    return sum[EpochCountW] ? '1 : sum[EpochCountW-1:0];
  endfunction

  function automatic product_t scaled(input count_t count);
    return {count, FracW'(0)};
  endfunction

  // PORT REGISTERS
  // Issue, feedback and mesh load are registered once to line up with the
  // training lanes, which reach this block one cycle after the port.
  logic issue_l2_q;
  engine_e issue_source_q;
  logic feedback_valid_q;
  fb_kind_e feedback_kind_q;
  engine_e feedback_source_q;
  logic victim_valid_q;
  logic [LineW-1:0] victim_line_q;
  logic [MeshW-1:0] mesh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_l2_q <= 1'b0;
      feedback_valid_q <= 1'b0;
      mesh_q <= '0;
    end else begin
      issue_l2_q <= issue_fire_i && issue_fill_i == FillL2;
      feedback_valid_q <= feedback_i.valid;
      mesh_q <= mesh_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_source_q <= issue_source_i;
    feedback_kind_q <= feedback_i.kind;
    feedback_source_q <= feedback_i.source;
    victim_valid_q <= feedback_i.victim_valid;
    victim_line_q <= feedback_i.victim_line;
  end

  // PORT EVENTS
  logic [NumEngines-1:0] useful;
  logic [NumEngines-1:0] late;
  logic [NumEngines-1:0] useless;
  logic insert;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      useful[e]  = feedback_valid_q && feedback_source_q == engine_e'(e) &&
                   (feedback_kind_q == FbFirstUse || feedback_kind_q == FbLateMerge);
      late[e]    = feedback_valid_q && feedback_source_q == engine_e'(e) &&
                   feedback_kind_q == FbLateMerge;
      useless[e] = feedback_valid_q && feedback_source_q == engine_e'(e) &&
                   feedback_kind_q == FbEvictUnused;
    end
    insert = feedback_valid_q && feedback_kind_q == FbFillDone && victim_valid_q;
  end

  // LANES
  // Lanes after the one that ends the epoch belong to the next epoch.
  logic epoch_end;
  logic [NumLanes-1:0] miss;
  logic [NumLanes-1:0][LineW-1:0] miss_line;
  logic [NumLanes-1:0] next_epoch;

  always_comb begin
    epoch_end = |epoch_end_i;
    for (int l = 0; l < NumLanes; l++) begin
      miss[l] = lanes_s0_i[l].valid && lanes_s0_i[l].kind == AccMiss;
      miss_line[l] = line_of(lanes_s0_i[l].addr);
      next_epoch[l] = 1'b0;
      for (int j = 0; j < l; j++) begin
        next_epoch[l] |= epoch_end_i[j];
      end
    end
  end

  // POLLUTION FILTER
  logic [NumLanes-1:0] pollution_hit;

  apf_pollution #(
      .Cfg(Cfg)
  ) u_pollution (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .miss_i       (miss),
      .miss_line_i  (miss_line),
      .insert_i     (insert),
      .insert_line_i(victim_line_q),
      .epoch_clear_i(epoch_end),
      .interval_i   (settings_i.poll_clear_interval),
      .hit_o        (pollution_hit)
  );

  // ENGINE RESTARTS
  // A CTRL write that turns an engine on or changes its mode restarts its counts. The settings
  // show the write one cycle after its access phase, and the flag waits one more cycle to meet
  // the issue and feedback events of the write's own cycle, which count after the restart.
  logic [NumEngines-1:0] enable_q;
  logic [NumEngines-1:0] adaptive_mode_q;
  logic [NumEngines-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= EnginesOnAtReset;
      adaptive_mode_q <= '1;
      restart_q <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        enable_q[e] <= settings_i.engine[e].enable;
        adaptive_mode_q[e] <= settings_i.engine[e].adaptive;
        restart_q[e] <= (settings_i.engine[e].enable && !enable_q[e]) ||
            settings_i.engine[e].adaptive != adaptive_mode_q[e];
      end
    end
  end

  // COUNT STAGE INPUTS
  logic count_end_q;
  logic [NumLanes-1:0] count_miss_q;
  logic [NumLanes-1:0] count_hit_q;
  logic [NumLanes-1:0] count_next_q;
  logic [MeshW-1:0] count_mesh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_end_q  <= 1'b0;
      count_miss_q <= '0;
      count_hit_q  <= '0;
      count_next_q <= '0;
      count_mesh_q <= '0;
    end else begin
      count_end_q  <= epoch_end;
      count_miss_q <= miss;
      count_hit_q  <= pollution_hit;
      count_next_q <= next_epoch;
      count_mesh_q <= mesh_q;
    end
  end

  // JUDGING SETTINGS
  // The settings in force for the boundary access are held for the judgement.
  logic [FracW-1:0] accuracy_high_q;
  logic [FracW-1:0] accuracy_low_q;
  logic [FracW-1:0] lateness_q;
  logic [FracW-1:0] pollution_q;
  logic [MinSamplesW-1:0] min_samples_q;
  logic [NumMesh-1:0][LevelW-1:0] mesh_ceiling_q;
  logic [NumEngines-1:0] adaptive_q;

  always_ff @(posedge clk_i) begin
    if (epoch_end) begin
      accuracy_high_q <= settings_i.accuracy_high;
      accuracy_low_q <= settings_i.accuracy_low;
      lateness_q <= settings_i.lateness;
      pollution_q <= settings_i.pollution;
      min_samples_q <= settings_i.min_samples;
      mesh_ceiling_q <= settings_i.mesh_ceiling;
      for (int e = 0; e < NumEngines; e++) begin
        adaptive_q[e] <= settings_i.engine[e].adaptive;
      end
    end
  end

  // JUDGING PIPELINE VALIDS
  logic snapshot_valid_q;
  logic product_valid_q;
  logic decide_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_valid_q <= 1'b0;
      product_valid_q  <= 1'b0;
      decide_valid_q   <= 1'b0;
    end else begin
      snapshot_valid_q <= count_end_q;
      product_valid_q  <= snapshot_valid_q;
      decide_valid_q   <= product_valid_q;
    end
  end

  // GLOBAL COUNTS
  logic [LaneCountW-1:0] miss_ending;
  logic [LaneCountW-1:0] miss_next;
  logic [LaneCountW-1:0] hit_ending;
  logic [LaneCountW-1:0] hit_next;

  always_comb begin
    miss_ending = '0;
    miss_next = '0;
    hit_ending = '0;
    hit_next = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (count_next_q[l]) begin
        miss_next += LaneCountW'(count_miss_q[l]);
        hit_next += LaneCountW'(count_hit_q[l]);
      end else begin
        miss_ending += LaneCountW'(count_miss_q[l]);
        hit_ending += LaneCountW'(count_hit_q[l]);
      end
    end
  end

  count_t misses_q;
  count_t hits_q;
  logic [MeshW-1:0] mesh_high_q;
  count_t misses_total;
  count_t hits_total;
  logic [MeshW-1:0] mesh_high;

  assign misses_total = add_saturate(misses_q, miss_ending);
  assign hits_total = add_saturate(hits_q, hit_ending);
  assign mesh_high = (count_mesh_q > mesh_high_q) ? count_mesh_q : mesh_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misses_q <= '0;
      hits_q <= '0;
      mesh_high_q <= '0;
    end else if (count_end_q) begin
      misses_q <= EpochCountW'(miss_next);
      hits_q <= EpochCountW'(hit_next);
      mesh_high_q <= '0;
    end else begin
      misses_q <= misses_total;
      hits_q <= hits_total;
      mesh_high_q <= mesh_high;
    end
  end

  // GLOBAL JUDGEMENT
  count_t snapshot_misses_q;
  count_t snapshot_hits_q;
  logic [MeshW-1:0] snapshot_mesh_q;
  logic [LevelW-1:0] ceiling_q;
  product_t pollution_product_q;
  logic polluting_q;

  always_ff @(posedge clk_i) begin
    if (count_end_q) begin
      snapshot_misses_q <= misses_total;
      snapshot_hits_q <= hits_total;
      snapshot_mesh_q <= mesh_high;
      ceiling_q <= mesh_ceiling_q[mesh_high];
    end
    if (snapshot_valid_q) begin
      pollution_product_q <= ProductW'(pollution_q) * ProductW'(snapshot_misses_q);
    end
    if (product_valid_q) begin
      polluting_q <= snapshot_hits_q != '0 && scaled(snapshot_hits_q) >= pollution_product_q;
    end
  end

  // ENGINE COUNTS AND JUDGEMENT
  logic [NumEngines-1:0] sampled;
  logic [NumEngines-1:0] accurate;
  logic [NumEngines-1:0] inaccurate;
  logic [NumEngines-1:0] lagging;
  logic [NumEngines-1:0] quiet;  // no L2 fill counted since the counts restarted
  epoch_engine_t [NumEngines-1:0] engine_stats;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic   issued_step_q;
    logic   useful_step_q;
    logic   late_step_q;
    logic   useless_step_q;
    count_t issued_q;
    count_t useful_q;
    count_t late_q;
    count_t useless_q;
    count_t issued_total;
    count_t useful_total;
    count_t late_total;
    count_t useless_total;
    count_t issued_base;
    count_t useful_base;
    count_t late_base;
    count_t useless_base;
    logic   reached;  // the ending epoch's counts hold enough samples

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_step_q <= 1'b0;
        useful_step_q <= 1'b0;
        late_step_q <= 1'b0;
        useless_step_q <= 1'b0;
      end else begin
        issued_step_q <= issue_l2_q && issue_source_q == engine_e'(e);
        useful_step_q <= useful[e];
        late_step_q <= late[e];
        useless_step_q <= useless[e];
      end
    end

    // A restart drops the stored counts but keeps the step of its own cycle
    assign issued_base = restart_q[e] ? '0 : issued_q;
    assign useful_base = restart_q[e] ? '0 : useful_q;
    assign late_base = restart_q[e] ? '0 : late_q;
    assign useless_base = restart_q[e] ? '0 : useless_q;

    assign issued_total = add_saturate(issued_base, LaneCountW'(issued_step_q));
    assign useful_total = add_saturate(useful_base, LaneCountW'(useful_step_q));
    assign late_total = add_saturate(late_base, LaneCountW'(late_step_q));
    assign useless_total = add_saturate(useless_base, LaneCountW'(useless_step_q));
    assign reached = issued_total >= EpochCountW'(min_samples_q);

    // An engine that was not sampled keeps its counts into the next epoch, because one that
    // issues fewer than S requests an epoch would otherwise never be judged.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q <= '0;
        useful_q <= '0;
        late_q <= '0;
        useless_q <= '0;
      end else if (count_end_q && reached) begin
        issued_q <= '0;
        useful_q <= '0;
        late_q <= '0;
        useless_q <= '0;
      end else begin
        issued_q <= issued_total;
        useful_q <= useful_total;
        late_q <= late_total;
        useless_q <= useless_total;
      end
    end

    // Snapshot, multiply, compare
    count_t snapshot_issued_q;
    count_t snapshot_useful_q;
    count_t snapshot_late_q;
    count_t snapshot_useless_q;
    product_t high_product_q;
    product_t low_product_q;
    product_t late_product_q;
    logic sampled_q;
    logic accurate_q;
    logic inaccurate_q;
    logic lagging_q;
    logic quiet_q;
    logic snapshot_sampled_q;

    always_ff @(posedge clk_i) begin
      if (count_end_q) begin
        snapshot_sampled_q <= reached;
        snapshot_issued_q <= issued_total;
        snapshot_useful_q <= useful_total;
        snapshot_late_q <= late_total;
        snapshot_useless_q <= useless_total;
      end
      if (snapshot_valid_q) begin
        high_product_q <= ProductW'(accuracy_high_q) * ProductW'(snapshot_issued_q);
        low_product_q  <= ProductW'(accuracy_low_q) * ProductW'(snapshot_issued_q);
        late_product_q <= ProductW'(lateness_q) * ProductW'(snapshot_useful_q);
      end
      if (product_valid_q) begin
        sampled_q <= snapshot_sampled_q;
        accurate_q <= snapshot_sampled_q && scaled(snapshot_useful_q) >= high_product_q;
        inaccurate_q <= snapshot_sampled_q && scaled(snapshot_useful_q) < low_product_q;
        lagging_q <= snapshot_late_q != '0 && scaled(snapshot_late_q) >= late_product_q;
        quiet_q <= snapshot_issued_q == '0;
      end
    end

    assign sampled[e] = sampled_q;
    assign accurate[e] = accurate_q;
    assign inaccurate[e] = inaccurate_q;
    assign lagging[e] = lagging_q;
    assign quiet[e] = quiet_q;

    // Last epoch, published with the levels it produced
    epoch_engine_t stats_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stats_q <= '0;
      end else if (decide_valid_q) begin
        stats_q.issued  <= snapshot_issued_q;
        stats_q.useful  <= snapshot_useful_q;
        stats_q.late    <= snapshot_late_q;
        stats_q.useless <= snapshot_useless_q;
      end
    end

    assign engine_stats[e] = stats_q;
  end

  // LEVEL RULES
  logic [1:0][NumEngines-1:0][LevelW-1:0] level_q;
  logic current_q;
  logic [NumEngines-1:0][LevelW-1:0] level_now;
  logic [NumEngines-1:0][LevelW-1:0] level_next;
  logic [NumEngines-1:0][FloorCountW-1:0] floor_count_q;  // Z, epoch ends at level 0
  logic [NumEngines-1:0][FloorCountW-1:0] floor_count_next;
  logic [NumEngines-1:0][BackoffW-1:0] backoff_q;  // F
  logic [NumEngines-1:0][BackoffW-1:0] backoff_next;
  logic [NumEngines-1:0] held_q;  // H, fell and not sampled since
  logic [NumEngines-1:0] held_next;
  logic [NumEngines-1:0] probing_q;  // R, climbed from level 0 and not sampled since
  logic [NumEngines-1:0] probing_next;
  logic [NumEngines-1:0] waited;
  logic [NumEngines-1:0] faulty;  // the fall rule's condition

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      level_now[e] = level_q[current_q][e];
      faulty[e] = inaccurate[e] || (sampled[e] && polluting_q && !accurate[e]);

      floor_count_next[e] = '0;
      if (level_now[e] == '0) begin
        floor_count_next[e] = (floor_count_q[e] == FloorCountW'(MaxFloorCount)) ?
            floor_count_q[e] : floor_count_q[e] + 1'b1;
      end
      waited[e] = floor_count_next[e] >= (FloorCountW'(2) << backoff_q[e]);

      level_next[e] = level_now[e];
      if (level_now[e] > ceiling_q) begin
        level_next[e] = level_now[e] - 1'b1;
      end else if (faulty[e]) begin
        if (level_now[e] != '0) begin
          level_next[e] = level_now[e] - 1'b1;
        end
      end else if (accurate[e] && (lagging[e] || level_now[e] == '0) &&
                   level_now[e] < ceiling_q && level_now[e] < TopLevel && !held_q[e] &&
                   (level_now[e] != '0 || waited[e])) begin
        level_next[e] = level_now[e] + 1'b1;
      end else if (!sampled[e] && level_now[e] > LevelW'(1)) begin
        level_next[e] = level_now[e] - 1'b1;
      end else if (level_now[e] == '0 && quiet[e] && waited[e] && ceiling_q != '0) begin
        level_next[e] = LevelW'(1);
      end

      // A climb from level 0 that its first judgement finds faulty doubles the wait
      backoff_next[e] = backoff_q[e];
      if (probing_q[e] && sampled[e]) begin
        if (faulty[e]) begin
          backoff_next[e] = (backoff_q[e] == BackoffW'(MaxBackoff)) ? backoff_q[e] :
              backoff_q[e] + 1'b1;
        end else begin
          backoff_next[e] = '0;
        end
      end
      probing_next[e] = (level_now[e] == '0 && level_next[e] == LevelW'(1)) ||
          (probing_q[e] && !sampled[e]);
      held_next[e] = (level_next[e] < level_now[e]) || (held_q[e] && !sampled[e]);

      if (!adaptive_q[e]) begin
        level_next[e] = level_now[e];
        floor_count_next[e] = floor_count_q[e];
        backoff_next[e] = backoff_q[e];
        probing_next[e] = probing_q[e];
        held_next[e] = held_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_count_q <= '0;
      backoff_q <= '0;
      held_q <= '0;
      probing_q <= '0;
    end else if (decide_valid_q) begin
      floor_count_q <= floor_count_next;
      backoff_q <= backoff_next;
      held_q <= held_next;
      probing_q <= probing_next;
    end
  end

  // GENERATIONS
  // The new levels go into the slot that is not current, and that slot becomes
  // current at the same edge. The old slot stays untouched until the next epoch
  // end, long after the front end has moved its stamp past it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= {2 * NumEngines{LevelW'(ResetLevel)}};
      current_q <= 1'b0;
    end else if (decide_valid_q) begin
      level_q[!current_q] <= level_next;
      current_q <= !current_q;
    end
  end

  // LAST EPOCH
  count_t epoch_misses_q;
  count_t epoch_hits_q;
  logic [MeshW-1:0] epoch_mesh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_misses_q <= '0;
      epoch_hits_q   <= '0;
      epoch_mesh_q   <= '0;
    end else if (decide_valid_q) begin
      epoch_misses_q <= snapshot_misses_q;
      epoch_hits_q   <= snapshot_hits_q;
      epoch_mesh_q   <= snapshot_mesh_q;
    end
  end

  // OUTPUTS
  assign level_o = level_q;

  always_comb begin
    epoch_stats_o.engine    = engine_stats;
    epoch_stats_o.misses    = epoch_misses_q;
    epoch_stats_o.pollution = epoch_hits_q;
    epoch_stats_o.mesh      = epoch_mesh_q;
  end

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      level_status_o[e] = level_q[current_q][e];
    end
  end

  always_comb begin
    events_o = '0;
    events_o.useful = useful;
    events_o.late = late;
    events_o.useless = useless;
    for (int l = 0; l < NumLanes; l++) begin
      events_o.pollution_hit += 2'(count_hit_q[l]);
    end
  end

  // Fields of the lanes and settings that the controller does not use.
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^settings_i ^ ^feedback_i;
    for (int l = 0; l < NumLanes; l++) begin
      unused_inputs ^= ^lanes_s0_i[l];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff reads the reset beside the async flops
  a_epoch_end_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(epoch_end_i));

  a_epoch_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   epoch_end |-> !(count_end_q || snapshot_valid_q || product_valid_q ||
                                   decide_valid_q));

  a_levels_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_end |-> ##4 decide_valid_q);

  for (genvar s = 0; s < 2; s++) begin : g_slot_checks
    a_slot_held_while_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni) current_q == 1'(s) |=> $stable(
        level_q[s]
    ));

    for (genvar e = 0; e < NumEngines; e++) begin : g_range
      a_level_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) level_q[s][e] <= TopLevel);
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_checks
    a_backoff_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     backoff_q[e] <= BackoffW'(MaxBackoff) &&
                     floor_count_q[e] <= FloorCountW'(MaxFloorCount));

    a_no_climb_while_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     decide_valid_q && held_q[e] |-> level_next[e] <= level_now[e] ||
                                                     level_now[e] == '0);

    a_decay_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     decide_valid_q && !sampled[e] && level_now[e] <= ceiling_q |->
                     level_next[e] >= level_now[e] || level_next[e] >= LevelW'(1));

    a_level_one_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     decide_valid_q |-> level_next[e] <= level_now[e] + 1'b1 &&
                                        level_now[e] <= level_next[e] + 1'b1);

    epoch_engine_t counts;
    epoch_engine_t counts_q;

    assign counts = {
      g_engine[e].issued_q, g_engine[e].useful_q, g_engine[e].late_q, g_engine[e].useless_q
    };

    always_ff @(posedge clk_i) begin
      counts_q <= counts;
    end

    a_counts_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                       count_end_q && g_engine[e].reached |=> counts == '0);

    // Saturated counts stay at the top, so no count of an engine that was not sampled drops.
    a_counts_carry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                       count_end_q && !g_engine[e].reached && !restart_q[e] |=>
                       counts.issued >= counts_q.issued && counts.useful >= counts_q.useful &&
                       counts.late >= counts_q.late && counts.useless >= counts_q.useless);

    // After a restart only the events of the write's cycle remain
    a_counts_restart_on_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                       restart_q[e] |=> counts.issued <= count_t'(1) &&
                                        counts.useful <= count_t'(1) &&
                                        counts.late <= count_t'(1) &&
                                        counts.useless <= count_t'(1));

    a_judged_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                       count_end_q |=> g_engine[e].snapshot_sampled_q ==
                                       (g_engine[e].snapshot_issued_q >=
                                        EpochCountW'(min_samples_q)));
  end

  a_stats_with_levels :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      epoch_stats_o
  ) |-> $past(
      decide_valid_q
  ));

  a_global_counts_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_end_q |=> misses_q < count_t'(NumLanes) && hits_q < count_t'(NumLanes) &&
                                   mesh_high_q == '0);

  a_ports_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {issue_fire_i, feedback_i.valid, epoch_end_i}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
