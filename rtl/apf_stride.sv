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
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam int unsigned Region4kBit = 12;
  localparam int unsigned Region2mBit = 21;
  localparam logic signed [StrideW-1:0] LineStep = StrideW'(1 << LineOffW);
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

  typedef struct packed {
    logic [ConfW-1:0]  conf;
    logic [AheadW-1:0] ahead;      // after the burst
    logic [AheadW-1:0] held;       // before the burst, kept when the sampling skips it
    logic              use_reach;
    logic              ready;
    logic [DegW-1:0]   count;      // before level-0 sampling
    logic sample;                  // the burst steps the sampling counter
  } advance_t;

  typedef struct packed {
    outcome_e                  outcome;
    entry_t                    entry;      // as written back, before level-0 sampling
    logic [AheadW-1:0]         held;
    logic                      use_reach;  // first candidate at A + reach, else at A + step
    logic                      ready;
    logic [DegW-1:0]           count;
    logic sample;
    logic signed [StrideW-1:0] step;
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

  // An access as stage 2 needs it, copied from the port lanes one cycle ahead of obs_s1_i
  typedef struct packed {
    logic [PaW-1:0]       addr;
    logic [LineStepW-1:0] line_next;  // line above A[23:6], modulo
    logic [LineStepW-1:0] line_prev;  // line below A[23:6], modulo
    logic                 region_2m;
    row_t                 row;
  } access_t;

  typedef struct packed {
    logic                      same_hash;
    logic                      same_set;
    logic [PaW-1:0]            addr_diff;  // lane 1 minus lane 0
    logic [LineStepW-1:0]      line_step;
    logic                      line_up;
    logic                      line_down;
    logic                      same_line;
    logic                      clear;      // lane 1 left lane 0's region
    logic [StrideLastW-1:0]    mirror;     // 2 * A0 - A1
    logic signed [StrideW-1:0] stride;     // the difference as a new stride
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
    logic                      covered;
  } stage3_t;

  // FUNCTIONS
  function automatic logic left_region(input logic [StrideLastW-1:Region4kBit] page,
                                       input logic [StrideLastW-1:Region4kBit] last_page,
                                       input logic region_2m);
    if (region_2m) return page[StrideLastW-1:Region2mBit] != last_page[StrideLastW-1:Region2mBit];
    return page != last_page;
  endfunction

  function automatic logic [StrideLastW-1:0] widen(input logic signed [StrideW-1:0] stride);
    return {{(StrideLastW - StrideW) {stride[StrideW-1]}}, stride};
  endfunction

  function automatic logic short_stride(input logic signed [StrideW-1:0] stride);
    return (stride != '0) && (stride <= LineStep) && (stride >= -LineStep);
  endfunction

  function automatic logic signed [StrideW-1:0] stride_of(input logic [StrideLastW-1:0] delta);
    logic [StrideLastW-StrideW:0] high;
    high = delta[StrideLastW-1:StrideW-1];
    return ((&high) || !(|high)) ? delta[StrideW-1:0] : '0;
  endfunction

  // A - last == stride modulo 2^24, tested without a carry chain: A + ~last + ~stride + 1 is all
  // ones exactly when the sum bits equal the inverted carry bits.
  function automatic logic lands_on(input logic [StrideLastW-1:0] addr,
                                    input logic [StrideLastW-1:0] last,
                                    input logic signed [StrideW-1:0] stride);
    logic [StrideLastW-1:0] sum;
    logic [StrideLastW-1:0] carry;
    logic [StrideLastW-1:0] wide;
    wide = ~widen(stride);
    sum = addr ^ ~last ^ wide;
    carry = {
      (addr[StrideLastW-2:0] & ~last[StrideLastW-2:0])
             | (addr[StrideLastW-2:0] & wide[StrideLastW-2:0])
             | (~last[StrideLastW-2:0] & wide[StrideLastW-2:0]),
      1'b1
    };
    return sum == ~carry;
  endfunction

  // The judgements read only some fields of the access, entry and pair they are given.
  /* verilator lint_off UNUSEDSIGNAL */
  // An access against one stored entry, with the sub-line rule as equality on the lines next to A
  function automatic judge_t judge_way(input access_t access, input entry_t entry);
    judge_t result;
    logic [LineStepW-1:0] line;
    logic [LineStepW-1:0] line_last;
    line = access.addr[StrideLastW-1:LineOffW];
    line_last = entry.last[StrideLastW-1:LineOffW];
    result.same_line = line == line_last;
    result.match = lands_on(access.addr[StrideLastW-1:0], entry.last, entry.stride) ||
        (short_stride(entry.stride) &&
         (line_last == (entry.stride[StrideW-1] ? access.line_next : access.line_prev)));
    result.clear = left_region(
        access.addr[StrideLastW-1:Region4kBit],
        entry.last[StrideLastW-1:Region4kBit],
        access.region_2m
    );
    result.stride = stride_of(access.addr[StrideLastW-1:0] - entry.last);
    return result;
  endfunction

  // Lane 1 against the entry that lane 0 has just written with the given stride
  function automatic judge_t judge_pair(input pair_t pair, input logic signed [StrideW-1:0] stride);
    judge_t result;
    logic [LineStepW-1:0] unit;
    unit = stride[StrideW-1] ? '1 : LineStepW'(1);
    result.same_line = pair.same_line;
    result.match = (pair.addr_diff[StrideLastW-1:0] == widen(stride)) ||
        (short_stride(stride) && (pair.line_step == unit));
    result.clear = pair.clear;
    result.stride = pair.stride;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic inside_page(input logic signed [StrideW-1:0] step);
    return (step < PageStep) && (step > -PageStep);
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

  function automatic logic [WayW-1:0] lowest(input logic [Ways-1:0] bits);
    logic [WayW-1:0] result;
    result = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (bits[w]) result = WayW'(w);
    end
    return result;
  endfunction

  function automatic logic [Ways-1:0] first_one(input logic [Ways-1:0] bits);
    logic [Ways-1:0] below;
    below = bits << 1;
    for (int span = 1; span < Ways; span = span * 2) below = below | (below << span);
    return bits & ~below;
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

  /* verilator lint_off UNUSEDSIGNAL */
  // Every comparison is between the prior run-ahead and a term of the row, and every result is the
  // prior plus a term of the row, so no add feeds another.
  function automatic advance_t advance(input logic [ConfW-1:0] conf, input logic [AheadW-1:0] prior,
                                       input logic clear, input logic [ConfW-1:0] threshold,
                                       input row_t row);
    advance_t result;
    logic restart;
    logic far;
    logic roomy;
    logic [DegW-1:0] count;
    logic [AheadW-1:0] full;
    logic below;
    restart = clear || (prior == '0);
    far = {1'b0, prior} >= row.beyond;
    roomy = $signed({2'b00, prior}) < $signed(row.limit);
    result.conf = (conf == '1) ? conf : conf + 1'b1;
    result.use_reach = !restart;
    result.ready = result.conf >= threshold;
    result.held = restart ? '0 : prior - 1'b1;
    if (restart) begin
      count = row.opening;
      full  = AheadW'(row.opening);
      below = row.distance != '0;
    end else if (far) begin
      count = '0;
      full  = prior - 1'b1;
      below = 1'b0;
    end else if (roomy) begin
      count = row.degree;
      full  = prior + row.extra;
      below = 1'b1;
    end else begin
      count = DegW'(row.beyond - {1'b0, prior});
      full  = AheadW'(row.distance);
      below = 1'b1;
    end
    result.count  = result.ready ? count : '0;
    result.ahead  = result.ready ? full : result.held;
    result.sample = row.sampled && result.ready && below && (row.degree != '0);
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
    result.held = prior.ahead;
    result.use_reach = 1'b0;
    result.ready = 1'b0;
    result.count = '0;
    result.sample = 1'b0;
    result.step = step_of(prior.stride);
    case (outcome)
      OutAlloc: begin
        result.entry = '{tag: tag, last: addr, stride: '0, conf: '0, ahead: '0};
        result.held  = '0;
        result.step  = LineStep;
      end
      OutMatch: begin
        result.entry.last = addr;
        result.entry.conf = advanced.conf;
        result.entry.ahead = advanced.ahead;
        result.held = advanced.held;
        result.use_reach = advanced.use_reach;
        result.ready = advanced.ready;
        result.count = advanced.count;
        result.sample = advanced.sample;
      end
      OutMismatch: begin
        result.entry = '{tag: prior.tag, last: addr, stride: stride, conf: '0, ahead: '0};
        result.held  = '0;
        result.step  = step_of(stride);
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic plan_t replan(input entry_t prior, input judge_t judged,
                                   input logic [TagW-1:0] tag, input logic [StrideLastW-1:0] addr,
                                   input logic [ConfW-1:0] threshold, input row_t row);
    return plan(
        outcome_of(
            1'b1, judged.same_line, judged.match
        ),
        prior,
        judged.stride,
        tag,
        addr,
        advance(
            prior.conf, prior.ahead, judged.clear, threshold, row)
    );
  endfunction

  // Level-0 sampling drops a burst that the counter skips and keeps the run-ahead it had before.
  function automatic plan_t sampled_plan(input plan_t planned, input logic skip);
    plan_t result;
    result = planned;
    if (planned.sample && skip) begin
      result.count = '0;
      result.entry.ahead = planned.held;
    end
    return result;
  endfunction

  function automatic plan_t pick(input logic [Ways-1:0] onehot, input plan_t [Ways-1:0] options);
    plan_t result;
    result = '0;
    for (int w = 0; w < Ways; w++) begin
      if (onehot[w]) result = result | options[w];
    end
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

  always_comb begin : p_pair
    logic [LineW-1:0] line_diff;
    logic [StrideLastW-1:0] low0;
    logic [StrideLastW-1:0] low1;
    low0 = lanes_s0_i[0].addr[StrideLastW-1:0];
    low1 = lanes_s0_i[1].addr[StrideLastW-1:0];
    line_diff = line_of(lanes_s0_i[1].addr) - line_of(lanes_s0_i[0].addr);
    pair_s1.same_hash = hash_s1[0] == hash_s1[1];
    pair_s1.same_set = read_s1[0].set == read_s1[1].set;
    pair_s1.addr_diff = lanes_s0_i[1].addr - lanes_s0_i[0].addr;
    pair_s1.line_step = low1[StrideLastW-1:LineOffW] - low0[StrideLastW-1:LineOffW];
    pair_s1.line_up = line_diff == LineW'(1);
    pair_s1.line_down = line_diff == '1;
    pair_s1.same_line = low1[StrideLastW-1:LineOffW] == low0[StrideLastW-1:LineOffW];
    pair_s1.clear = left_region(low1[StrideLastW-1:Region4kBit], low0[StrideLastW-1:Region4kBit],
                                access_s1[1].region_2m);
    pair_s1.mirror = (low0 << 1) - low1;
    pair_s1.stride = stride_of(low1 - low0);
  end

  always_ff @(posedge clk_i) begin : p_stage1
    read_q   <= read_s1;
    pair_q   <= pair_s1;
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

  logic [ConfW-1:0] threshold;
  logic [NumLanes-1:0][StrideLastW-1:0] addr_low;

  // A disable empties the burst FIFO at once, not with the access pipeline
  logic fifo_enable;
  assign fifo_enable = settings_i.engine[EngStride].enable;
  assign threshold   = threshold_q;

  always_comb begin : p_settings
    for (int l = 0; l < NumLanes; l++) begin
      taken[l] = obs_s1_i[l].valid && enable_q;
      addr_low[l] = access_q[l].addr[StrideLastW-1:0];
    end
  end

  // STAGE 2: TAG COMPARE AND JUDGEMENT
  // Every way is judged and planned in parallel with the tag compare, and lane 1 is planned for
  // every way that lane 0 may hit, so the tag compare only drives the final selects.
  logic   [NumLanes-1:0][Ways-1:0] tag_hit;
  judge_t [NumLanes-1:0][Ways-1:0] way_judge;
  judge_t [    Ways-1:0]           lane1_judge;  // lane 1 after a lane-0 mismatch on way w

  always_comb begin : p_compare
    for (int l = 0; l < NumLanes; l++) begin
      for (int w = 0; w < Ways; w++) begin
        tag_hit[l][w]   = read_q[l].valid[w] && (read_q[l].entry[w].tag == read_q[l].tag);
        way_judge[l][w] = judge_way(access_q[l], read_q[l].entry[w]);
      end
    end

    // A lane-0 mismatch hands lane 1 the difference A0 - last as its stride. Lane 1 matches it
    // when last is the mirror of A1 around A0, which needs no subtract after the read.
    for (int w = 0; w < Ways; w++) begin
      logic signed [StrideW-1:0] stride;
      stride = way_judge[0][w].stride;
      lane1_judge[w] = judge_pair(pair_q, stride);
      if (stride != '0) begin
        lane1_judge[w].match = (read_q[0].entry[w].last == pair_q.mirror) || (
            short_stride(stride) && (pair_q.line_step == (stride[StrideW-1] ? '1 : LineStepW'(1))));
      end
    end
  end

  // STAGE 2: LANES
  logic [SampleW-1:0] sample_q;
  logic [SampleW-1:0] sample_mask;
  logic [SampleW-1:0] sample_one;
  logic [SampleW-1:0] sample_two;
  logic [SampleW-1:0] sample_next;
  logic [NumLanes-1:0][WayW-1:0] hit_way;
  logic [NumLanes-1:0][Ways-1:0] hit_onehot;
  plan_t [NumLanes-1:0] planned;
  plan_t [Ways-1:0] option0;
  plan_t [Ways-1:0] option1_own;
  plan_t [Ways-1:0] option1_after;  // lane 1 on the entry that lane 0 hit in way w
  logic [NumLanes-1:0][DegW-1:0] count;
  logic same_entry;
  logic same_set;
  logic exact;
  first_e first_lane1;

  assign sample_mask = ~({SampleW{1'b1}} << level0_shift_q);
  assign sample_one  = (sample_q + 1'b1) & sample_mask;
  assign sample_two  = (sample_q + SampleW'(2)) & sample_mask;

  always_comb begin : p_lanes
    logic hit0;
    logic hit1;
    logic [Ways-1:0] valid1;
    logic [Ways-1:0] hit_vec1;
    logic [Ways-1:1] plru1;
    plan_t plan0;
    plan_t plan1;
    plan_t alloc1;
    logic skip0;
    logic skip1;
    logic [Ways-1:0] exact_way;
    entry_t allocated;
    logic [NumLanes-1:0] sample_steps;

    skip0 = sample_q != '0;

    // Lane 0, one plan per way
    for (int w = 0; w < Ways; w++) begin
      entry_t prior0;
      judge_t judged0;
      // Lane 1 reads only the outcome and the entry of lane 0's plan.
      /* verilator lint_off UNUSEDSIGNAL */
      plan_t lane0;
      /* verilator lint_on UNUSEDSIGNAL */
      judge_t judged1;
      logic signed [StrideW-1:0] step0;
      prior0 = read_q[0].entry[w];
      judged0 = way_judge[0][w];
      option0[w] = replan(prior0, judged0, read_q[0].tag, addr_low[0], threshold, access_q[0].row);
      lane0 = sampled_plan(option0[w], skip0);

      // Lane 1 behind lane 0 on the same entry, read only after a lane-0 match or mismatch
      judged1 = (lane0.outcome == OutMatch) ? judge_pair(pair_q, lane0.entry.stride) :
          lane1_judge[w];
      option1_after[w] =
          replan(lane0.entry, judged1, read_q[1].tag, addr_low[1], threshold, access_q[1].row);

      // Lane 1 is one step on from lane 0 exactly
      step0 = step_of(prior0.stride);
      if ((step0 == LineStep) || (step0 == -LineStep)) begin
        exact_way[w] = step0[StrideW-1] ? pair_q.line_down : pair_q.line_up;
      end else begin
        exact_way[w] = pair_q.addr_diff == PaW'(step0);
      end
    end

    hit0 = |tag_hit[0];
    hit_onehot[0] = first_one(tag_hit[0]);
    hit_way[0] = lowest(tag_hit[0]);
    write_set[0] = read_q[0].set;
    write_way[0] = hit0 ? hit_way[0] : alloc_way(read_q[0].valid, read_q[0].plru);
    plan0 = hit0 ? pick(hit_onehot[0], option0) :
        plan(OutAlloc, '0, '0, read_q[0].tag, addr_low[0], '0);
    planned[0] = sampled_plan(plan0, skip0);
    count[0] = planned[0].count;
    skip1 = (taken[0] && plan0.sample) ? (sample_one != '0) : skip0;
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
    hit_onehot[1] = first_one(hit_vec1);
    hit_way[1] = lowest(hit_vec1);
    write_set[1] = read_q[1].set;
    write_way[1] = hit1 ? hit_way[1] : alloc_way(valid1, plru1);
    write_plru[1] = plru_touch(plru1, write_way[1]);

    // Lane 1 on its own read, which also stands for the case where lane 0 left the entry as read
    for (int w = 0; w < Ways; w++) begin
      option1_own[w] = replan(read_q[1].entry[w], way_judge[1][w], read_q[1].tag, addr_low[1],
                              threshold, access_q[1].row);
    end

    // Lane 1 on the entry that lane 0 allocated
    allocated = '{tag: read_q[0].tag, last: addr_low[0], stride: '0, conf: '0, ahead: '0};
    alloc1 = replan(allocated, judge_pair(pair_q, '0), read_q[1].tag, addr_low[1], threshold,
                    access_q[1].row);

    if (!hit1) begin
      plan1 = plan(OutAlloc, '0, '0, read_q[1].tag, addr_low[1], '0);
    end else if (!same_entry || (plan0.outcome == OutSame)) begin
      plan1 = pick(hit_onehot[1], option1_own);
    end else if (!hit0) begin
      plan1 = alloc1;
    end else begin
      plan1 = pick(hit_onehot[0], option1_after);
    end
    planned[1] = sampled_plan(plan1, skip1);

    count[1] = planned[1].count;
    sample_steps = {taken[0] && plan0.sample, taken[1] && plan1.sample};
    case (sample_steps)
      2'b00:   sample_next = sample_q;
      2'b11:   sample_next = sample_two;
      default: sample_next = sample_one;
    endcase
    write_entry[1] = planned[1].entry;

    // A lane-1 burst that continues lane 0's entry needs lane 0's reach, which is a product of
    // stage 3. When lane 0 issued nothing and lane 1 is exactly one step on, its first candidate
    // is lane 0's first address. Otherwise lane 0's burst is ahead of it in the FIFO and its
    // first address is added one cycle later. Lane 1 can only use the reach after a lane-0 match,
    // which keeps the stride as read, so the step is taken from the read entry.
    exact = |(exact_way & hit_onehot[0]);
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
      s3_d[l].addr = access_q[l].addr;
      s3_d[l].step = planned[l].step;
      s3_d[l].ahead = write_entry[l].ahead;
      s3_d[l].count = count[l];
      s3_d[l].use_reach = planned[l].use_reach;
      s3_d[l].reach = read_q[l].reach[hit_way[l]];
      for (int k = 0; k < NumLanes; k++) begin
        s3_d[l].forward[k] = s3_q[k].taken && (s3_q[k].set == write_set[l])
                             && (s3_q[k].way == write_way[l]);
      end
      s3_d[l].conf = write_entry[l].conf;
      s3_d[l].fill = (access_q[l].row.l2_fill && (write_entry[l].conf >= l2_fill_threshold_q))
                     ? FillL2 : FillLlc;
      s3_d[l].region_2m = access_q[l].region_2m;
      s3_d[l].covered = taken[l] && (planned[l].outcome == OutMatch) && planned[l].ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s3_d;
    end
  end

  // STAGE 3: COVERED MARK
  // A stride of a region or more never issues, so the other engines keep its accesses
  always_comb begin : p_covered
    for (int l = 0; l < NumLanes; l++) begin
      covered_o[l] = s3_q[l].covered && (s3_q[l].region_2m || inside_page(s3_q[l].step));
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
