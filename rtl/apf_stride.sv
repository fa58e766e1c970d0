// Per-PC stride engine with a two-lane reference prediction table and its burst FIFO.
module apf_stride
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // TRAINING
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine reads only its own fields out of the shared lanes, settings, commands and levels.
    input obs_t      [NumLanes-1:0]                             lanes_s0_i,
    input obs_t      [NumLanes-1:0]                             obs_s1_i,
    input settings_t                                            settings_i,
    input cmd_t                                                 cmd_i,
    input logic      [         1:0][NumEngines-1:0][LevelW-1:0] level_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 tick_i,

    // CANDIDATES
    output logic          cand_valid_o,
    output cand_t         cand_o,
    input  logic          cand_ready_i,
    output burst_events_t events_o,

    // COVERED ACCESSES
    output logic [NumLanes-1:0] covered_o
);

  // GEOMETRY
  localparam int unsigned Sets = Cfg.StrideSets;
  localparam int unsigned Ways = Cfg.StrideWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned TagW = PcHashW - SetW;
  localparam int unsigned ReachW = StrideW + AheadW;  // ahead * step in bytes, signed
  localparam int unsigned LineStepW = StrideLastW - LineOffW;
  localparam int unsigned Region4kBit = 12;
  localparam logic signed [StrideW-1:0] PageStep = StrideW'(1 << Region4kBit);
  localparam int unsigned NumWrites = NumLanes + 1;  // late lane-1 burst, lane 0, lane 1

  // TYPES
  typedef struct packed {
    logic [TagW-1:0]           tag;
    logic [StrideLastW-1:0]    last;
    logic signed [StrideW-1:0] stride;
    logic [ConfW-1:0]          conf;
    logic [AheadW-1:0]         ahead;
  } entry_t;

  // Row of an access with the terms of the burst arithmetic that depend on the row alone
  typedef struct packed {
    logic [DistW-1:0]  distance;
    logic [DegW-1:0]   degree;
    logic              l2_fill;
    logic [AheadW:0]   beyond;    // distance + 1
    logic [AheadW+1:0] limit;     // distance + 1 - degree, signed
    logic [AheadW-1:0] extra;     // degree - 1, modulo
    logic [DegW-1:0]   opening;   // count when the run-ahead starts from 0
    logic              sampled;   // adaptive at level 0
  } row_t;

  // First address of a lane-1 burst
  typedef enum logic [1:0] {
    FirstOwn,    // its own add
    FirstLane0,  // equal to lane 0's first address
    FirstLate    // one cycle later, from lane 0's reach
  } first_e;

  typedef struct packed {
    logic [SetW-1:0]             set;
    logic [TagW-1:0]             tag;
    logic [Ways-1:0]             valid;
    entry_t [Ways-1:0]           entry;
    logic [Ways-1:0][ReachW-1:0] reach;
    logic [Ways-1:1]             plru;
  } set_read_t;

  // An access as stage 2 needs it, copied from the port lanes one cycle ahead of obs_s1_i
  typedef struct packed {
    logic [PaW-1:0]       addr;
    logic [LineStepW-1:0] line_next;  // line above A[23:6], modulo
    logic [LineStepW-1:0] line_prev;  // line below A[23:6], modulo
    logic                 region_2m;
    row_t                 row;
  } access_t;

  typedef struct packed {
    logic                      taken;
    logic                      push;
    first_e                    first;
    logic [SetW-1:0]           set;
    logic [WayW-1:0]           way;
    logic [PaW-1:0]            addr;
    logic signed [StrideW-1:0] step;
    logic [AheadW-1:0]         ahead;
    logic [DegW-1:0]           count;
    logic                      use_reach;
    logic [ReachW-1:0]         reach;
    logic [NumLanes-1:0]       forward;    // reach of lane k in the previous cycle's stage 3
    logic [ConfW-1:0]          conf;
    fill_e                     fill;
    logic                      region_2m;
    logic                      covered;
  } stage3_t;

  // FUNCTIONS
  function automatic logic inside_page(input logic signed [StrideW-1:0] step);
    return (step < PageStep) && (step > -PageStep);
  endfunction

  function automatic logic [DegW-1:0] burst_count(input logic [AheadW-1:0] ahead,
                                                  input logic [DistW-1:0] distance,
                                                  input logic [DegW-1:0] degree);
    logic [AheadW-1:0] room;
    if (ahead >= distance) return '0;
    room = distance - ahead;
    return (room > AheadW'(degree)) ? degree : DegW'(room);
  endfunction

  function automatic row_t row_terms(input level_row_t row, input logic sampled);
    row_t result;
    result.distance = row.distance;
    result.degree = row.degree;
    result.l2_fill = row.l2_fill;
    result.beyond = (AheadW + 1)'(row.distance) + 1'b1;
    result.limit = (AheadW + 2)'(row.distance) + 1'b1 - (AheadW + 2)'(row.degree);
    result.extra = AheadW'(row.degree) - 1'b1;
    result.opening = burst_count('0, row.distance, row.degree);
    result.sampled = sampled;
    return result;
  endfunction

  // TABLE
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:1] plru_q;
  entry_t [Sets-1:0][Ways-1:0] entry_q;
  logic [Sets-1:0][Ways-1:0][ReachW-1:0] reach_q;

  // Stage 2 and stage 3 write ports, declared early for the write-through into stage 1
  logic [NumLanes-1:0] taken;
  logic [NumLanes-1:0][SetW-1:0] write_set;
  logic [NumLanes-1:0][WayW-1:0] write_way;
  entry_t [NumLanes-1:0] write_entry;
  logic [NumLanes-1:0][Ways-1:1] write_plru;
  stage3_t [NumLanes-1:0] s3_q;
  logic [NumLanes-1:0][ReachW-1:0] reach_s3;

  // STAGE 1: HASH AND SET READ
  logic [NumLanes-1:0][PcHashW-1:0] hash_s1;
  set_read_t [NumLanes-1:0] read_s1;
  set_read_t [NumLanes-1:0] read_q;

  always_comb begin : p_read
    for (int l = 0; l < NumLanes; l++) begin
      hash_s1[l] = pc_hash(lanes_s0_i[l].pc);
      read_s1[l].set = hash_s1[l][SetW-1:0];
      read_s1[l].tag = hash_s1[l][PcHashW-1:SetW];
      read_s1[l].valid = valid_q[read_s1[l].set];
      read_s1[l].entry = entry_q[read_s1[l].set];
      read_s1[l].reach = reach_q[read_s1[l].set];
      read_s1[l].plru = plru_q[read_s1[l].set];

      // Writes of this cycle are merged in, lane 1 over lane 0, so the next access sees them.
      for (int k = 0; k < NumLanes; k++) begin
        if (taken[k] && (write_set[k] == read_s1[l].set)) begin
          read_s1[l].valid[write_way[k]] = 1'b1;
          read_s1[l].entry[write_way[k]] = write_entry[k];
          read_s1[l].plru = write_plru[k];
        end
        if (s3_q[k].taken && (s3_q[k].set == read_s1[l].set)) begin
          read_s1[l].reach[s3_q[k].way] = reach_s3[k];
        end
      end
    end
  end

  // The address, region and row of an access are taken from the port lanes, which carry the same
  // access one cycle before obs_s1_i. The level is read one cycle early as well. That is safe
  // because new levels are written at least three cycles before the first access stamped with
  // their generation reaches this stage.
  access_t [NumLanes-1:0] access_s1;
  access_t [NumLanes-1:0] access_q;

  always_comb begin : p_access
    for (int l = 0; l < NumLanes; l++) begin
      logic [LevelW-1:0] level;
      logic [LineStepW-1:0] line;
      level = level_i[lanes_s0_i[l].gen][EngStride];
      line = lanes_s0_i[l].addr[StrideLastW-1:LineOffW];
      access_s1[l].addr = lanes_s0_i[l].addr;
      access_s1[l].line_next = line + 1'b1;
      access_s1[l].line_prev = line - 1'b1;
      access_s1[l].region_2m = settings_i.region_2m && lanes_s0_i[l].large_page;
      access_s1[l].row = row_terms(
        row_of(
          settings_i.engine[EngStride], level
        ),
        settings_i.engine[EngStride].adaptive && (level == '0)
      );
    end
  end

  always_ff @(posedge clk_i) begin : p_stage1
    read_q   <= read_s1;
    access_q <= access_s1;
  end

  // STAGE 2: SETTINGS PER ACCESS
  // Settings are taken one cycle early, so that an access uses the values in force in the cycle
  // after it was presented, the same cycle in which the front end applies the enable.
  logic enable_q;
  logic [ConfW-1:0] threshold_q;
  logic [ConfW-1:0] l2_fill_threshold_q;
  logic [SampleShiftW-1:0] level0_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_settings_q
    if (!rst_ni) begin
      enable_q <= 1'b0;
      threshold_q <= '0;
      l2_fill_threshold_q <= '0;
      level0_shift_q <= '0;
    end else begin
      enable_q <= settings_i.engine[EngStride].enable;
      threshold_q <= settings_i.stride_conf_threshold;
      l2_fill_threshold_q <= settings_i.l2_fill_threshold;
      level0_shift_q <= settings_i.level0_shift;
    end
  end

  // A disable empties the burst FIFO at once, not with the access pipeline
  logic fifo_enable;
  assign fifo_enable = settings_i.engine[EngStride].enable;

  always_comb begin : p_taken
    for (int l = 0; l < NumLanes; l++) begin
      taken[l] = obs_s1_i[l].valid && enable_q;
      write_set[l] = read_q[l].set;
    end
  end

  // STAGE 2: JUDGEMENT AND PLAN
  logic [NumLanes-1:0][WayW-1:0] hit_way;
  logic [NumLanes-1:0][DegW-1:0] count;
  logic [NumLanes-1:0][StrideW-1:0] step;
  logic [NumLanes-1:0] use_reach;
  logic [NumLanes-1:0] covered_s2;
  logic follow;
  logic next_step;

  apf_stride_plan #(
      .Cfg    (Cfg),
      .EntryT (entry_t),
      .ReadT  (set_read_t),
      .AccessT(access_t),
      .RowT   (row_t)
  ) u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hash_s1_i     (hash_s1),
      .access_s1_i   (access_s1),
      .access_i      (access_q),
      .read_i        (read_q),
      .taken_i       (taken),
      .threshold_i   (threshold_q),
      .level0_shift_i(level0_shift_q),
      .write_way_o   (write_way),
      .write_entry_o (write_entry),
      .write_plru_o  (write_plru),
      .hit_way_o     (hit_way),
      .count_o       (count),
      .step_o        (step),
      .use_reach_o   (use_reach),
      .covered_o     (covered_s2),
      .follow_o      (follow),
      .next_step_o   (next_step)
  );

  // A lane-1 burst that continues lane 0's entry needs lane 0's reach, which is a product of
  // stage 3. When lane 0 issued nothing and lane 1 is exactly one step on, its first candidate
  // is lane 0's first address. Otherwise lane 0's burst is ahead of it in the FIFO and its
  // first address is added one cycle later.
  first_e first_lane1;

  always_comb begin : p_first_lane1
    first_lane1 = FirstOwn;
    if (follow) begin
      first_lane1 = ((count[0] == '0) && next_step) ? FirstLane0 : FirstLate;
    end
  end

  // STAGE 2: TABLE WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_table_control
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      for (int k = 0; k < NumLanes; k++) begin
        if (taken[k]) begin
          valid_q[write_set[k]][write_way[k]] <= 1'b1;
          plru_q[write_set[k]] <= write_plru[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_table_data
    for (int k = 0; k < NumLanes; k++) begin
      if (taken[k]) entry_q[write_set[k]][write_way[k]] <= write_entry[k];
    end
    for (int k = 0; k < NumLanes; k++) begin
      if (s3_q[k].taken) reach_q[s3_q[k].set][s3_q[k].way] <= reach_s3[k];
    end
  end

  // STAGE 2: TO STAGE 3
  stage3_t [NumLanes-1:0] s3_d;

  always_comb begin : p_stage3_d
    for (int l = 0; l < NumLanes; l++) begin
      s3_d[l].taken = taken[l];
      s3_d[l].push = taken[l] && (count[l] != '0);
      s3_d[l].first = (l == 1) ? first_lane1 : FirstOwn;
      s3_d[l].set = write_set[l];
      s3_d[l].way = write_way[l];
      s3_d[l].addr = access_q[l].addr;
      s3_d[l].step = step[l];
      s3_d[l].ahead = write_entry[l].ahead;
      s3_d[l].count = count[l];
      s3_d[l].use_reach = use_reach[l];
      s3_d[l].reach = read_q[l].reach[hit_way[l]];
      for (int k = 0; k < NumLanes; k++) begin
        s3_d[l].forward[k] = s3_q[k].taken && (s3_q[k].set == write_set[l])
                             && (s3_q[k].way == write_way[l]);
      end
      s3_d[l].conf = write_entry[l].conf;
      s3_d[l].fill = (access_q[l].row.l2_fill && (write_entry[l].conf >= l2_fill_threshold_q))
                     ? FillL2 : FillLlc;
      s3_d[l].region_2m = access_q[l].region_2m;
      s3_d[l].covered = covered_s2[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s3_d;
    end
  end

  // Regions from lane 0's to lane 1's, in lane 1's region size, for the region test of a lane-1
  // burst that starts at lane 0's first address. Exact while lane 1 is one step on.
  logic [RegionOffsetW-1:0] lane1_regions_q;
  logic [RegionOffsetW-1:0] lane1_regions_less_q;

  always_ff @(posedge clk_i) begin : p_lane1_regions
    logic [RegionOffsetW-1:0] regions;
    regions = regions_between(access_q[0].addr, access_q[1].addr, access_q[1].region_2m);
    lane1_regions_q <= regions;
    lane1_regions_less_q <= regions - 1'b1;
  end

  // STAGE 3: COVERED MARK
  // A stride of a region or more never issues, so the other engines keep its accesses
  always_comb begin : p_covered
    for (int l = 0; l < NumLanes; l++) begin
      covered_o[l] = s3_q[l].covered && (s3_q[l].region_2m || inside_page(s3_q[l].step));
    end
  end

  // STAGE 3: FIRST TARGET ADD
  // A trigger whose first candidate lies outside its region pushes no burst. The region test
  // runs on the offset beside the add instead of on its sum, which keeps the 52-bit add out of
  // the FIFO's write enables.
  logic [NumLanes-1:0][PaW-1:0] first;
  logic [NumLanes-1:0][RegionOffsetW-1:0] offset;
  logic [NumWrites-1:0] in_region;
  burst_t [NumWrites-1:0] burst;
  logic [NumWrites-1:0] push;
  logic [NumLanes-1:0][ReachW-1:0] reach_s4;
  logic late_q;
  burst_t late_q_burst;

  always_comb begin : p_stage3
    for (int l = 0; l < NumLanes; l++) begin
      logic [ReachW-1:0] reach;
      logic signed [ReachW-1:0] ahead_wide;
      logic signed [ReachW-1:0] step_wide;
      reach = s3_q[l].reach;
      for (int k = 0; k < NumLanes; k++) begin
        if (s3_q[l].forward[k]) reach = reach_s4[k];
      end
      first[l] = s3_q[l].addr + (s3_q[l].use_reach ? PaW'($signed(reach)) : PaW'(s3_q[l].step));
      offset[l] = s3_q[l].use_reach ? RegionOffsetW'($signed(reach)) : RegionOffsetW'(s3_q[l].step);

      // The reach for the next access runs beside the add, so the next access needs one add.
      ahead_wide = ReachW'(s3_q[l].ahead);
      step_wide = ReachW'(s3_q[l].step);
      reach_s3[l] = ahead_wide * step_wide;
    end

    for (int l = 0; l < NumLanes; l++) begin
      burst[l+1].addr = first[l];
      burst[l+1].step = s3_q[l].step;
      burst[l+1].count = s3_q[l].count;
      burst[l+1].trigger_line = line_of(s3_q[l].addr);
      burst[l+1].region_2m = s3_q[l].region_2m;
      burst[l+1].conf = s3_q[l].conf;
      burst[l+1].fill = s3_q[l].fill;
      burst[l+1].source = EngStride;
    end
    if (s3_q[1].first == FirstLane0) burst[2].addr = first[0];
    in_region[1] = lands_in_region(s3_q[0].addr, offset[0], s3_q[0].region_2m);
    in_region[2] = (s3_q[1].first == FirstLane0) ? lands_regions_on(
        s3_q[0].addr, offset[0], lane1_regions_q, lane1_regions_less_q, s3_q[1].region_2m) :
        lands_in_region(s3_q[1].addr, offset[1], s3_q[1].region_2m);
    push[1] = s3_q[0].push && in_region[1];
    push[2] = s3_q[1].push && (s3_q[1].first != FirstLate) && in_region[2];

    // STAGE 4: LATE LANE-1 ADD
    burst[0] = late_q_burst;
    burst[0].addr = late_q_burst.addr + PaW'($signed(reach_s4[0]));
    in_region[0] = lands_in_region(late_q_burst.addr, RegionOffsetW'($signed(reach_s4[0])),
                                   late_q_burst.region_2m);
    push[0] = late_q && in_region[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_late
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= s3_q[1].push && (s3_q[1].first == FirstLate) && fifo_enable && !cmd_i.flush;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage3_q
    reach_s4 <= reach_s3;
    late_q_burst <= burst[2];
    late_q_burst.addr <= s3_q[1].addr;
  end

  // BURST FIFO
  logic [$clog2(NumWrites+1)-1:0] dropped;
  logic [1:0] dropped_q;

  apf_burst #(
      .Depth    (Cfg.BurstDepth),
      .NumWrites(NumWrites)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (fifo_enable),
      .flush_i     (cmd_i.flush),
      .tick_i      (tick_i),
      .age_limit_i (settings_i.age_limit),
      .push_i      (push),
      .burst_i     (burst),
      .cand_valid_o(cand_valid_o),
      .cand_o      (cand_o),
      .cand_ready_i(cand_ready_i),
      .drop_o      (dropped),
      .age_out_o   (events_o.burst_age_out)
  );

  // The drop count follows the region test of both writes, so it leaves through a register to keep
  // that test off the output path. Its counter moves one cycle later than the other counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_drop_q
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= 2'(dropped);
    end
  end

  assign events_o.burst_drop = dropped_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_geometry :
    assert ((Sets >= 2) && (Ways >= 2) && ((1 << SetW) == Sets) && ((1 << WayW) == Ways));
  end

  a_lane0_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_q[1].push && (s3_q[1].first == FirstLane0) |-> s3_q[0].use_reach);

  // The offset test must agree with the region of the full sum on every write port
  for (genvar k = 0; k < NumWrites; k++) begin : g_region_checks
    a_region_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((k == 0) ? late_q : (k == 1) ? s3_q[0].push : s3_q[1].push
                      && (s3_q[1].first != FirstLate)) |-> in_region[k] == same_region(
        line_of(burst[k].addr), burst[k].trigger_line, burst[k].region_2m
    ));
  end

  // The copies taken from the port lanes must agree with obs_s1_i, and the levels must not have
  // moved between the two stages.
  engine_cfg_t check_engine_q;
  logic check_region_q;

  always_ff @(posedge clk_i) begin : p_check
    check_engine_q <= settings_i.engine[EngStride];
    check_region_q <= settings_i.region_2m;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_copy_checks
    logic [LevelW-1:0] level;
    assign level = level_i[obs_s1_i[l].gen][EngStride];

    a_access_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) taken[l] |->
                     (access_q[l].addr == obs_s1_i[l].addr)
                     && (access_q[l].region_2m == (check_region_q && obs_s1_i[l].large_page)));

    a_row_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) taken[l] |->
                     access_q[l].row == row_terms(
        row_of(check_engine_q, level), check_engine_q.adaptive && (level == '0)
    ));

    a_covered_conf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     covered_o[l] |-> s3_q[l].taken && (s3_q[l].conf >= $past(
        threshold_q
    )));

    a_push_covered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s3_q[l].push |-> s3_q[l].covered);
  end

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cand_valid_o, events_o, covered_o}
  ));
`endif

endmodule
