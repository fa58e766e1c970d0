// Judgement and plan of both stride lanes against their sets, with the level-0 sampling counter.
module apf_stride_plan
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type EntryT = logic,
    parameter type ReadT = logic,
    parameter type AccessT = logic,
    parameter type RowT = logic,
    localparam int unsigned Ways = Cfg.StrideWays,
    localparam int unsigned WayW = $clog2(Ways)
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // STAGE 1
    input logic [NumLanes-1:0][PcHashW-1:0] hash_s1_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The plan reads only some fields of each access and set read.
    input AccessT [NumLanes-1:0] access_s1_i,

    // STAGE 2
    input AccessT [NumLanes-1:0] access_i,
    input ReadT [NumLanes-1:0] read_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumLanes-1:0] taken_i,
    input logic [ConfW-1:0] threshold_i,
    input logic [SampleShiftW-1:0] level0_shift_i,

    // TABLE WRITE
    output logic  [NumLanes-1:0][WayW-1:0] write_way_o,
    output EntryT [NumLanes-1:0]           write_entry_o,
    output logic  [NumLanes-1:0][Ways-1:1] write_plru_o,

    // BURST PLAN
    output logic [NumLanes-1:0][WayW-1:0] hit_way_o,
    output logic [NumLanes-1:0][DegW-1:0] count_o,
    output logic [NumLanes-1:0][StrideW-1:0] step_o,
    output logic [NumLanes-1:0] use_reach_o,
    output logic [NumLanes-1:0] covered_o,  // taken on a match at the threshold
    output logic follow_o,  // lane 1 continues lane 0's burst from its reach
    output logic next_step_o  // lane 1 is one step on from lane 0
);

  // GEOMETRY
  localparam int unsigned SetW = $clog2(Cfg.StrideSets);
  localparam int unsigned TagW = PcHashW - SetW;
  localparam int unsigned LineStepW = StrideLastW - LineOffW;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam int unsigned Region4kBit = 12;
  localparam int unsigned Region2mBit = 21;
  localparam logic signed [StrideW-1:0] LineStep = StrideW'(1 << LineOffW);

  // TYPES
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
    logic [AheadW-1:0] held;       // before the burst, kept when the sampling skips it
    logic              use_reach;
    logic              ready;
    logic [DegW-1:0]   count;      // before level-0 sampling
    logic sample;                  // the burst steps the sampling counter
  } advance_t;

  typedef struct packed {
    outcome_e                  outcome;
    EntryT                     entry;      // as written back, before level-0 sampling
    logic [AheadW-1:0]         held;
    logic                      use_reach;  // first candidate at A + reach, else at A + step
    logic                      ready;
    logic [DegW-1:0]           count;
    logic sample;
    logic signed [StrideW-1:0] step;
  } plan_t;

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
  function automatic judge_t judge_way(input AccessT access, input EntryT entry);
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

  function automatic logic signed [StrideW-1:0] step_of(input logic signed [StrideW-1:0] stride);
    if ((stride >= LineStep) || (stride <= -LineStep)) return stride;
    return stride[StrideW-1] ? -LineStep : LineStep;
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
                                       input RowT row);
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
      input outcome_e outcome, input EntryT prior, input logic signed [StrideW-1:0] stride,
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

  function automatic plan_t replan(input EntryT prior, input judge_t judged,
                                   input logic [TagW-1:0] tag, input logic [StrideLastW-1:0] addr,
                                   input logic [ConfW-1:0] threshold, input RowT row);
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

  // STAGE 1: LANE PAIR
  pair_t pair_s1;
  pair_t pair_q;

  always_comb begin : p_pair
    logic [LineW-1:0] line_diff;
    logic [StrideLastW-1:0] low0;
    logic [StrideLastW-1:0] low1;
    low0 = access_s1_i[0].addr[StrideLastW-1:0];
    low1 = access_s1_i[1].addr[StrideLastW-1:0];
    line_diff = line_of(access_s1_i[1].addr) - line_of(access_s1_i[0].addr);
    pair_s1.same_hash = hash_s1_i[0] == hash_s1_i[1];
    pair_s1.same_set = hash_s1_i[0][SetW-1:0] == hash_s1_i[1][SetW-1:0];
    pair_s1.addr_diff = access_s1_i[1].addr - access_s1_i[0].addr;
    pair_s1.line_step = low1[StrideLastW-1:LineOffW] - low0[StrideLastW-1:LineOffW];
    pair_s1.line_up = line_diff == LineW'(1);
    pair_s1.line_down = line_diff == '1;
    pair_s1.same_line = low1[StrideLastW-1:LineOffW] == low0[StrideLastW-1:LineOffW];
    pair_s1.clear = left_region(low1[StrideLastW-1:Region4kBit], low0[StrideLastW-1:Region4kBit],
                                access_s1_i[1].region_2m);
    pair_s1.mirror = (low0 << 1) - low1;
    pair_s1.stride = stride_of(low1 - low0);
  end

  always_ff @(posedge clk_i) begin : p_pair_q
    pair_q <= pair_s1;
  end

  // STAGE 2: TAG COMPARE AND JUDGEMENT
  // Every way is judged and planned in parallel with the tag compare, and lane 1 is planned for
  // every way that lane 0 may hit, so the tag compare only drives the final selects.
  logic   [NumLanes-1:0][       Ways-1:0] tag_hit;
  judge_t [NumLanes-1:0][       Ways-1:0] way_judge;
  judge_t [    Ways-1:0]                  lane1_judge;  // lane 1 after a lane-0 mismatch on way w
  logic   [NumLanes-1:0][StrideLastW-1:0] addr_low;

  always_comb begin : p_compare
    for (int l = 0; l < NumLanes; l++) begin
      addr_low[l] = access_i[l].addr[StrideLastW-1:0];
      for (int w = 0; w < Ways; w++) begin
        tag_hit[l][w]   = read_i[l].valid[w] && (read_i[l].entry[w].tag == read_i[l].tag);
        way_judge[l][w] = judge_way(access_i[l], read_i[l].entry[w]);
      end
    end

    // A lane-0 mismatch hands lane 1 the difference A0 - last as its stride. Lane 1 matches it
    // when last is the mirror of A1 around A0, which needs no subtract after the read.
    for (int w = 0; w < Ways; w++) begin
      logic signed [StrideW-1:0] stride;
      stride = way_judge[0][w].stride;
      lane1_judge[w] = judge_pair(pair_q, stride);
      if (stride != '0) begin
        lane1_judge[w].match = (read_i[0].entry[w].last == pair_q.mirror) || (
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
  logic [NumLanes-1:0][Ways-1:0] hit_onehot;
  plan_t [NumLanes-1:0] planned;
  plan_t [Ways-1:0] option0;
  plan_t [Ways-1:0] option1_own;
  plan_t [Ways-1:0] option1_after;  // lane 1 on the entry that lane 0 hit in way w
  logic same_entry;
  logic same_set;

  assign sample_mask = ~({SampleW{1'b1}} << level0_shift_i);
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
    EntryT allocated;
    logic [NumLanes-1:0] sample_steps;

    skip0 = sample_q != '0;

    // Lane 0, one plan per way
    for (int w = 0; w < Ways; w++) begin
      EntryT prior0;
      judge_t judged0;
      // Lane 1 reads only the outcome and the entry of lane 0's plan.
      /* verilator lint_off UNUSEDSIGNAL */
      plan_t lane0;
      /* verilator lint_on UNUSEDSIGNAL */
      judge_t judged1;
      logic signed [StrideW-1:0] step0;
      prior0 = read_i[0].entry[w];
      judged0 = way_judge[0][w];
      option0[w] =
          replan(prior0, judged0, read_i[0].tag, addr_low[0], threshold_i, access_i[0].row);
      lane0 = sampled_plan(option0[w], skip0);

      // Lane 1 behind lane 0 on the same entry, read only after a lane-0 match or mismatch
      judged1 = (lane0.outcome == OutMatch) ? judge_pair(pair_q, lane0.entry.stride) :
          lane1_judge[w];
      option1_after[w] =
          replan(lane0.entry, judged1, read_i[1].tag, addr_low[1], threshold_i, access_i[1].row);

      // Lane 1 is one step on from lane 0 exactly. Lane 1 can only use lane 0's reach after a
      // lane-0 match, which keeps the stride as read, so the step is taken from the read entry.
      step0 = step_of(prior0.stride);
      if ((step0 == LineStep) || (step0 == -LineStep)) begin
        exact_way[w] = step0[StrideW-1] ? pair_q.line_down : pair_q.line_up;
      end else begin
        exact_way[w] = pair_q.addr_diff == PaW'(step0);
      end
    end

    hit0 = |tag_hit[0];
    hit_onehot[0] = first_one(tag_hit[0]);
    hit_way_o[0] = lowest(tag_hit[0]);
    write_way_o[0] = hit0 ? hit_way_o[0] : alloc_way(read_i[0].valid, read_i[0].plru);
    plan0 = hit0 ? pick(hit_onehot[0], option0) :
        plan(OutAlloc, '0, '0, read_i[0].tag, addr_low[0], '0);
    planned[0] = sampled_plan(plan0, skip0);
    skip1 = (taken_i[0] && plan0.sample) ? (sample_one != '0) : skip0;
    write_entry_o[0] = planned[0].entry;
    write_plru_o[0] = plru_touch(read_i[0].plru, write_way_o[0]);

    // Lane 1 way
    same_entry = taken_i[0] && pair_q.same_hash;
    same_set = taken_i[0] && pair_q.same_set;
    valid1 = read_i[1].valid;
    hit_vec1 = tag_hit[1];
    plru1 = read_i[1].plru;
    if (same_set) begin
      valid1[write_way_o[0]] = 1'b1;
      hit_vec1[write_way_o[0]] = same_entry;
      plru1 = write_plru_o[0];
    end
    hit1 = |hit_vec1;
    hit_onehot[1] = first_one(hit_vec1);
    hit_way_o[1] = lowest(hit_vec1);
    write_way_o[1] = hit1 ? hit_way_o[1] : alloc_way(valid1, plru1);
    write_plru_o[1] = plru_touch(plru1, write_way_o[1]);

    // Lane 1 on its own read, which also stands for the case where lane 0 left the entry as read
    for (int w = 0; w < Ways; w++) begin
      option1_own[w] = replan(
        read_i[1].entry[w],
        way_judge[1][w],
        read_i[1].tag,
        addr_low[1],
        threshold_i,
        access_i[1].row
      );
    end

    // Lane 1 on the entry that lane 0 allocated
    allocated = '{tag: read_i[0].tag, last: addr_low[0], stride: '0, conf: '0, ahead: '0};
    alloc1 = replan(allocated, judge_pair(pair_q, '0), read_i[1].tag, addr_low[1], threshold_i,
                    access_i[1].row);

    if (!hit1) begin
      plan1 = plan(OutAlloc, '0, '0, read_i[1].tag, addr_low[1], '0);
    end else if (!same_entry || (plan0.outcome == OutSame)) begin
      plan1 = pick(hit_onehot[1], option1_own);
    end else if (!hit0) begin
      plan1 = alloc1;
    end else begin
      plan1 = pick(hit_onehot[0], option1_after);
    end
    planned[1] = sampled_plan(plan1, skip1);
    write_entry_o[1] = planned[1].entry;

    // Sampling counter steps
    sample_steps = {taken_i[0] && plan0.sample, taken_i[1] && plan1.sample};
    case (sample_steps)
      2'b00:   sample_next = sample_q;
      2'b11:   sample_next = sample_two;
      default: sample_next = sample_one;
    endcase

    // Lane 1 continuing lane 0's burst
    next_step_o = |(exact_way & hit_onehot[0]);
    follow_o = same_entry && (planned[0].outcome != OutSame) && planned[1].use_reach;
  end

  // STAGE 2: BURST PLAN
  always_comb begin : p_burst_plan
    for (int l = 0; l < NumLanes; l++) begin
      count_o[l] = planned[l].count;
      step_o[l] = planned[l].step;
      use_reach_o[l] = planned[l].use_reach;
      covered_o[l] = taken_i[l] && (planned[l].outcome == OutMatch) && planned[l].ready;
    end
  end

  // LEVEL-0 SAMPLING
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_checks
    a_ahead_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     taken_i[l] |-> write_entry_o[l].ahead <= AheadW'(MaxDistance));

    a_victim_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(plru_victim(
        read_i[l].plru
    )) < Ways);

    a_count_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     taken_i[l] |-> count_o[l] <= DegW'(MaxDegree));
  end

  a_lane1_same_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   same_entry && taken_i[1] |-> write_way_o[1] == write_way_o[0]);

  a_reach_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   follow_o |-> planned[0].outcome == OutMatch);
`endif

endmodule
