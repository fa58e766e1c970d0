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
    output burst_events_t events_o
);

  // GEOMETRY
  localparam int unsigned Sets = Cfg.StrideSets;
  localparam int unsigned Ways = Cfg.StrideWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned TagW = PcHashW - SetW;
  localparam int unsigned ReachW = StrideW + AheadW;  // ahead * step in bytes, signed
  localparam int unsigned LineStepW = StrideLastW - LineOffW;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam int unsigned Region4kBit = 12;
  localparam int unsigned Region2mBit = 21;
  localparam logic signed [StrideW-1:0] LineStep = StrideW'(1 << LineOffW);
  localparam int unsigned NumWrites = NumLanes + 1;  // late lane-1 burst, lane 0, lane 1
  localparam int unsigned NumOutcomes = 4;

  // TYPES
  typedef struct packed {
    logic [TagW-1:0]           tag;
    logic [StrideLastW-1:0]    last;
    logic signed [StrideW-1:0] stride;
    logic [ConfW-1:0]          conf;
    logic [AheadW-1:0]         ahead;
  } entry_t;

  typedef struct packed {
    logic                      same_line;
    logic                      match;
    logic                      clear;      // the access left the region of the last one
    logic signed [StrideW-1:0] stride;     // delta as a new stride, 0 when out of range
  } judge_t;

  typedef enum logic [1:0] {
    OutAlloc,
    OutSame,
    OutMatch,
    OutMismatch
  } outcome_e;

  typedef struct packed {
    logic [ConfW-1:0]  conf;
    logic [AheadW-1:0] ahead;      // after the burst
    logic              use_reach;
    logic [DegW-1:0]   count;      // after level-0 sampling
    logic sample;                  // the burst steps the sampling counter
  } advance_t;

  typedef struct packed {
    outcome_e        outcome;
    entry_t          entry;      // as written back
    logic            use_reach;  // first candidate at A + reach, else at A + step
    logic [DegW-1:0] count;
    logic sample;
  } plan_t;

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

  typedef struct packed {
    logic                 same_hash;
    logic                 same_set;
    logic [PaW-1:0]       addr_diff;  // lane 1 minus lane 0
    logic [LineStepW-1:0] line_step;
    logic                 line_up;
    logic                 line_down;
  } pair_t;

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
  } stage3_t;

  // FUNCTIONS
  function automatic logic left_region(input logic [StrideLastW-1:Region4kBit] page,
                                       input logic [StrideLastW-1:Region4kBit] last_page,
                                       input logic region_2m);
    if (region_2m) return page[StrideLastW-1:Region2mBit] != last_page[StrideLastW-1:Region2mBit];
    return page != last_page;
  endfunction

  function automatic judge_t judge(input logic [StrideLastW-1:0] delta,
                                   input logic [LineStepW-1:0] line_step, input logic clear,
                                   input logic signed [StrideW-1:0] stride);
    judge_t result;
    logic [StrideLastW-1:0] wide;
    logic [LineStepW-1:0] unit;
    logic short_stride;
    logic [StrideLastW-StrideW:0] high;
    wide = {{(StrideLastW - StrideW) {stride[StrideW-1]}}, stride};
    unit = stride[StrideW-1] ? '1 : LineStepW'(1);
    short_stride = (stride != '0) && (stride <= LineStep) && (stride >= -LineStep);
    high = delta[StrideLastW-1:StrideW-1];
    result.same_line = line_step == '0;
    result.match = (delta == wide) || (short_stride && (line_step == unit));
    result.clear = clear;
    result.stride = ((&high) || !(|high)) ? delta[StrideW-1:0] : '0;
    return result;
  endfunction

  function automatic logic signed [StrideW-1:0] step_of(input logic signed [StrideW-1:0] stride);
    if ((stride >= LineStep) || (stride <= -LineStep)) return stride;
    return stride[StrideW-1] ? -LineStep : LineStep;
  endfunction

  function automatic logic [DegW-1:0] burst_count(input logic [AheadW-1:0] ahead,
                                                  input logic [DistW-1:0] distance,
                                                  input logic [DegW-1:0] degree);
    logic [AheadW-1:0] room;
    if (ahead >= distance) return '0;
    room = distance - ahead;
    return (room > AheadW'(degree)) ? degree : DegW'(room);
  endfunction

  function automatic logic [WayW-1:0] lowest(input logic [Ways-1:0] bits);
    logic [WayW-1:0] result;
    result = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (bits[w]) result = WayW'(w);
    end
    return result;
  endfunction

  function automatic logic [WayW-1:0] plru_victim(input logic [Ways-1:1] bits);
    logic [WayW:0] node;
    node = (WayW + 1)'(1);
    for (int depth = 0; depth < WayW; depth++) node = {node[WayW-1:0], bits[node]};
    return node[WayW-1:0];
  endfunction

  function automatic logic [Ways-1:1] plru_touch(input logic [Ways-1:1] bits,
                                                 input logic [WayW-1:0] way);
    logic [Ways-1:1] result;
    logic [  WayW:0] leaf;
    result = bits;
    leaf   = {1'b1, way};
    for (int depth = 0; depth < WayW; depth++) begin
      result[leaf>>(WayW-depth)] = !leaf[WayW-1-depth];
    end
    return result;
  endfunction

  function automatic logic [WayW-1:0] alloc_way(input logic [Ways-1:0] valid,
                                                input logic [Ways-1:1] plru);
    if (&valid) return plru_victim(plru);
    return lowest(~valid);
  endfunction

  // The ahead after the burst is formed beside the burst count instead of after it, and the late
  // skip input only chooses between finished results.
  function automatic advance_t advance(
      input logic [ConfW-1:0] conf, input logic [AheadW-1:0] prior, input logic clear,
      input logic sampled, input logic skip, input logic [ConfW-1:0] threshold,
      input logic [DistW-1:0] distance, input logic [DegW-1:0] degree);
    advance_t result;
    logic [AheadW-1:0] ahead;
    logic [AheadW-1:0] room;
    logic [AheadW-1:0] full;
    logic [DegW-1:0] count;
    logic ready;
    ahead = (clear || (prior == '0)) ? '0 : prior - 1'b1;
    room = distance - ahead;
    result.conf = (conf == '1) ? conf : conf + 1'b1;
    result.use_reach = !clear && (prior != '0);
    ready = result.conf >= threshold;
    count = ready ? burst_count(ahead, distance, degree) : '0;
    if (ahead >= distance) full = ahead;
    else if (room > AheadW'(degree)) full = ahead + AheadW'(degree);
    else full = distance;
    result.sample = sampled && ready && (ahead < distance) && (degree != '0);
    if (result.sample && skip) begin
      result.count = '0;
      result.ahead = ahead;
    end else begin
      result.count = count;
      result.ahead = ready ? full : ahead;
    end
    return result;
  endfunction

  function automatic outcome_e outcome_of(input logic hit, input logic same_line,
                                          input logic match);
    if (!hit) return OutAlloc;
    if (same_line) return OutSame;
    if (match) return OutMatch;
    return OutMismatch;
  endfunction

  function automatic plan_t plan(
      input outcome_e outcome, input entry_t prior, input logic signed [StrideW-1:0] stride,
      input logic [TagW-1:0] tag, input logic [StrideLastW-1:0] addr, input advance_t advanced);
    plan_t result;
    result.outcome = outcome;
    result.entry = prior;
    result.use_reach = 1'b0;
    result.count = '0;
    result.sample = 1'b0;
    case (outcome)
      OutAlloc: begin
        result.entry = '{tag: tag, last: addr, stride: '0, conf: '0, ahead: '0};
      end
      OutMatch: begin
        result.entry.last = addr;
        result.entry.conf = advanced.conf;
        result.entry.ahead = advanced.ahead;
        result.use_reach = advanced.use_reach;
        result.count = advanced.count;
        result.sample = advanced.sample;
      end
      OutMismatch: begin
        result.entry = '{tag: prior.tag, last: addr, stride: stride, conf: '0, ahead: '0};
      end
      default: ;
    endcase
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
  pair_t pair_s1;
  pair_t pair_q;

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

  always_comb begin : p_pair
    logic [LineW-1:0] line_diff;
    line_diff = line_of(lanes_s0_i[1].addr) - line_of(lanes_s0_i[0].addr);
    pair_s1.same_hash = hash_s1[0] == hash_s1[1];
    pair_s1.same_set = read_s1[0].set == read_s1[1].set;
    pair_s1.addr_diff = lanes_s0_i[1].addr - lanes_s0_i[0].addr;
    pair_s1.line_step = lanes_s0_i[1].addr[StrideLastW-1:LineOffW]
                        - lanes_s0_i[0].addr[StrideLastW-1:LineOffW];
    pair_s1.line_up = line_diff == LineW'(1);
    pair_s1.line_down = line_diff == '1;
  end

  always_ff @(posedge clk_i) begin : p_stage1
    read_q <= read_s1;
    pair_q <= pair_s1;
  end

  // STAGE 2: SETTINGS PER ACCESS
  // Settings are taken one cycle early, so that an access uses the values in force in the cycle
  // after it was presented, the same cycle in which the front end applies the enable.
  engine_cfg_t engine_q;
  logic region_mode_q;
  logic [ConfW-1:0] threshold_q;
  logic [ConfW-1:0] l2_fill_threshold_q;
  logic [SampleShiftW-1:0] level0_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_settings_q
    if (!rst_ni) begin
      engine_q <= '0;
      region_mode_q <= 1'b0;
      threshold_q <= '0;
      l2_fill_threshold_q <= '0;
      level0_shift_q <= '0;
    end else begin
      engine_q <= settings_i.engine[EngStride];
      region_mode_q <= settings_i.region_2m;
      threshold_q <= settings_i.stride_conf_threshold;
      l2_fill_threshold_q <= settings_i.l2_fill_threshold;
      level0_shift_q <= settings_i.level0_shift;
    end
  end

  engine_cfg_t engine;
  logic enable;
  logic [ConfW-1:0] threshold;
  logic [NumLanes-1:0][StrideLastW-1:0] addr_low;
  logic [NumLanes-1:0] region_2m;
  logic [NumLanes-1:0] sampled;
  level_row_t [NumLanes-1:0] row;

  assign engine = engine_q;
  assign enable = engine.enable;

  // A disable empties the burst FIFO at once, not with the access pipeline
  logic fifo_enable;
  assign fifo_enable = settings_i.engine[EngStride].enable;
  assign threshold   = threshold_q;

  always_comb begin : p_settings
    for (int l = 0; l < NumLanes; l++) begin
      logic [LevelW-1:0] level;
      level = level_i[obs_s1_i[l].gen][EngStride];
      taken[l] = obs_s1_i[l].valid && enable;
      addr_low[l] = obs_s1_i[l].addr[StrideLastW-1:0];
      region_2m[l] = region_mode_q && obs_s1_i[l].large_page;
      sampled[l] = engine.adaptive && (level == '0);
      row[l] = row_of(engine, level);
    end
  end

  // STAGE 2: TAG COMPARE AND DELTAS
  // Every way is judged in parallel with the tag compare, so only a way select follows it.
  logic   [NumLanes-1:0][Ways-1:0] tag_hit;
  judge_t [NumLanes-1:0][Ways-1:0] way_judge;
  judge_t [    Ways-1:0]           lane1_judge;  // lane 1 after a lane-0 mismatch on way w
  logic                            clear_pair;

  always_comb begin : p_compare
    for (int l = 0; l < NumLanes; l++) begin
      for (int w = 0; w < Ways; w++) begin
        logic [StrideLastW-1:0] last;
        last = read_q[l].entry[w].last;
        tag_hit[l][w] = read_q[l].valid[w] && (read_q[l].entry[w].tag == read_q[l].tag);
        way_judge[l][w] = judge(
          addr_low[l] - last,
          addr_low[l][StrideLastW-1:LineOffW] - last[StrideLastW-1:LineOffW],
          left_region(
            addr_low[l][StrideLastW-1:Region4kBit], last[StrideLastW-1:Region4kBit], region_2m[l]
          ),
          read_q[l].entry[w].stride
        );
      end
    end

    // A lane-0 mismatch hands lane 1 a stride that is itself a subtract, so lane 1 is judged
    // against every way before the way select.
    clear_pair = left_region(addr_low[1][StrideLastW-1:Region4kBit],
                             addr_low[0][StrideLastW-1:Region4kBit], region_2m[1]);
    for (int w = 0; w < Ways; w++) begin
      lane1_judge[w] = judge(pair_q.addr_diff[StrideLastW-1:0], pair_q.line_step, clear_pair,
                             way_judge[0][w].stride);
    end
  end

  // STAGE 2: LANES
  logic [SampleW-1:0] sample_q;
  logic [SampleW-1:0] sample_mask;
  logic [SampleW-1:0] sample_lane0;
  logic [SampleW-1:0] sample_next;
  logic [NumLanes-1:0][WayW-1:0] hit_way;
  plan_t [NumLanes-1:0] planned;
  plan_t [NumOutcomes-1:0] option1;
  logic [NumLanes-1:0][DegW-1:0] count;
  logic same_entry;
  logic same_set;
  logic exact;
  first_e first_lane1;

  assign sample_mask = ~({SampleW{1'b1}} << level0_shift_q);

  always_comb begin : p_lanes
    logic hit0;
    logic hit1;
    logic [Ways-1:0] valid1;
    logic [Ways-1:0] hit_vec1;
    logic [Ways-1:1] plru1;
    entry_t prior0;
    judge_t judged0;
    advance_t advanced0;
    logic skip1;
    entry_t prior1;
    judge_t judged1;
    logic signed [StrideW-1:0] step_lane0;

    // Lane 0
    hit0 = |tag_hit[0];
    hit_way[0] = lowest(tag_hit[0]);
    write_set[0] = read_q[0].set;
    write_way[0] = hit0 ? hit_way[0] : alloc_way(read_q[0].valid, read_q[0].plru);
    prior0 = read_q[0].entry[hit_way[0]];
    judged0 = way_judge[0][hit_way[0]];
    advanced0 = advance(
      prior0.conf,
      prior0.ahead,
      judged0.clear,
      taken[0] && sampled[0],
      sample_q != '0,
      threshold,
      row[0].distance,
      row[0].degree
    );
    planned[0] = plan(
      outcome_of(
        hit0, judged0.same_line, judged0.match
      ),
      prior0,
      judged0.stride,
      read_q[0].tag,
      addr_low[0],
      advanced0
    );

    count[0] = planned[0].count;
    sample_lane0 = planned[0].sample ? ((sample_q + 1'b1) & sample_mask) : sample_q;
    skip1 = sample_lane0 != '0;
    write_entry[0] = planned[0].entry;
    write_plru[0] = plru_touch(read_q[0].plru, write_way[0]);

    // Lane 1 way
    same_entry = taken[0] && pair_q.same_hash;
    same_set = taken[0] && pair_q.same_set;
    valid1 = read_q[1].valid;
    hit_vec1 = tag_hit[1];
    plru1 = read_q[1].plru;
    if (same_set) begin
      valid1[write_way[0]] = 1'b1;
      hit_vec1[write_way[0]] = same_entry;
      plru1 = write_plru[0];
    end
    hit1 = |hit_vec1;
    hit_way[1] = lowest(hit_vec1);
    write_set[1] = read_q[1].set;
    write_way[1] = hit1 ? hit_way[1] : alloc_way(valid1, plru1);
    write_plru[1] = plru_touch(plru1, write_way[1]);

    // Lane 1 is planned for every outcome of lane 0 at once, and the late outcome picks one. On
    // lane 0's entry it starts from the entry as lane 0 would write it and uses the address
    // differences from stage 1. The own read stands in for OutSame, which leaves the entry as read.
    for (int o = 0; o < NumOutcomes; o++) begin
      logic hit;
      if (outcome_e'(o) == OutSame) begin
        hit = hit1;
        prior1 = read_q[1].entry[hit_way[1]];
        judged1 = way_judge[1][hit_way[1]];
      end else begin
        hit = 1'b1;
        prior1 = plan(outcome_e'(o), prior0, judged0.stride, read_q[0].tag, addr_low[0],
                      advanced0).entry;
        judged1 =
            judge(pair_q.addr_diff[StrideLastW-1:0], pair_q.line_step, clear_pair, prior1.stride);
        if (outcome_e'(o) == OutMismatch) judged1 = lane1_judge[hit_way[0]];
      end
      option1[o] = plan(
        outcome_of(
          hit, judged1.same_line, judged1.match
        ),
        prior1,
        judged1.stride,
        read_q[1].tag,
        addr_low[1],
        advance(
          prior1.conf,
          prior1.ahead,
          judged1.clear,
          taken[1] && sampled[1],
          skip1,
          threshold,
          row[1].distance,
          row[1].degree)
      );
    end
    planned[1] = same_entry ? option1[planned[0].outcome] : option1[OutSame];

    count[1] = planned[1].count;
    sample_next = planned[1].sample ? ((sample_lane0 + 1'b1) & sample_mask) : sample_lane0;
    write_entry[1] = planned[1].entry;

    // A lane-1 burst that continues lane 0's entry needs lane 0's reach, which is a product of
    // stage 3. When lane 0 issued nothing and lane 1 is exactly one step on, its first candidate
    // is lane 0's first address. Otherwise lane 0's burst is ahead of it in the FIFO and its
    // first address is added one cycle later. Lane 1 can only use the reach after a lane-0 match,
    // which keeps the stride as read, so the step is taken from the read entry.
    step_lane0 = step_of(prior0.stride);
    if ((step_lane0 == LineStep) || (step_lane0 == -LineStep)) begin
      exact = step_lane0[StrideW-1] ? pair_q.line_down : pair_q.line_up;
    end else begin
      exact = pair_q.addr_diff == PaW'(step_lane0);
    end
    first_lane1 = FirstOwn;
    if (same_entry && (planned[0].outcome != OutSame) && planned[1].use_reach) begin
      first_lane1 = ((count[0] == '0) && exact) ? FirstLane0 : FirstLate;
    end
  end

  // STAGE 2: TABLE WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_table_control
    if (!rst_ni) begin
      valid_q  <= '0;
      plru_q   <= '0;
      sample_q <= '0;
    end else begin
      for (int k = 0; k < NumLanes; k++) begin
        if (taken[k]) begin
          valid_q[write_set[k]][write_way[k]] <= 1'b1;
          plru_q[write_set[k]] <= write_plru[k];
        end
      end
      sample_q <= sample_next;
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
      s3_d[l].addr = obs_s1_i[l].addr;
      s3_d[l].step = step_of(write_entry[l].stride);
      s3_d[l].ahead = write_entry[l].ahead;
      s3_d[l].count = count[l];
      s3_d[l].use_reach = planned[l].use_reach;
      s3_d[l].reach = read_q[l].reach[hit_way[l]];
      for (int k = 0; k < NumLanes; k++) begin
        s3_d[l].forward[k] = s3_q[k].taken && (s3_q[k].set == write_set[l])
                             && (s3_q[k].way == write_way[l]);
      end
      s3_d[l].conf = write_entry[l].conf;
      s3_d[l].fill = (row[l].l2_fill && (write_entry[l].conf >= l2_fill_threshold_q))
                     ? FillL2 : FillLlc;
      s3_d[l].region_2m = region_2m[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s3_d;
    end
  end

  // STAGE 3: FIRST TARGET ADD
  logic [NumLanes-1:0][PaW-1:0] first;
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
    push[1] = s3_q[0].push;
    push[2] = s3_q[1].push && (s3_q[1].first != FirstLate);

    // STAGE 4: LATE LANE-1 ADD
    burst[0] = late_q_burst;
    burst[0].addr = late_q_burst.addr + PaW'($signed(reach_s4[0]));
    push[0] = late_q;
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

  assign events_o.burst_drop = 2'(dropped);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_geometry :
    assert ((Sets >= 2) && (Ways >= 2) && ((1 << SetW) == Sets) && ((1 << WayW) == Ways));
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_checks
    a_ahead_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     taken[l] |-> write_entry[l].ahead <= AheadW'(MaxDistance));

    a_victim_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(plru_victim(
        read_q[l].plru
    )) < Ways);

    a_count_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     taken[l] |-> count[l] <= DegW'(MaxDegree));
  end

  a_lane1_same_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   same_entry && taken[1] |-> write_way[1] == write_way[0]);

  a_reach_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_lane1 != FirstOwn |-> planned[0].outcome == OutMatch);

  a_lane0_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_q[1].push && (s3_q[1].first == FirstLane0) |-> s3_q[0].use_reach);

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cand_valid_o, events_o}));
`endif

endmodule
