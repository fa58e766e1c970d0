// Footprint burst FIFO that replays a pattern one candidate a cycle, nearest line first.
module apf_spatial_burst
  import apf_pkg::*;
#(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned OrderW = 2 * (RegionLines - 1),
    localparam int unsigned LimitW = $clog2(4 * MaxDegree + 1)
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input logic            enable_i,
    input logic            flush_i,
    input logic            tick_i,
    input logic [AgeW-1:0] age_limit_i,

    // BURST IN
    input logic               push_i,
    input logic  [ LineW-1:0] trigger_line_i,
    input logic  [OrderW-1:0] order_i,         // bit 2k-2 is offset t+k, bit 2k-1 is t-k
    input logic  [LimitW-1:0] limit_i,
    input logic               region_2m_i,
    input fill_e              fill_i,

    // CANDIDATES OUT
    output logic  cand_valid_o,
    output cand_t cand_o,
    input  logic  cand_ready_i,

    // EVENTS
    output logic drop_o,
    output logic age_out_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned UsedW = $clog2(Depth + 1);
  localparam int unsigned RankW = $clog2(OrderW);

  typedef struct packed {
    logic [LineW-1:0]  trigger_line;
    logic [OrderW-1:0] order;         // candidates not yet presented
    logic [LimitW-1:0] left;          // candidates the count limit still allows
    logic              region_2m;
    fill_e             fill;
    logic [AgeW-1:0]   age;
  } slot_t;

  // Candidate of one slot and what remains after it
  typedef struct packed {
    logic [RegionOffW-1:0] offset;
    logic [OrderW-1:0]     rest;
    logic                  last;
  } next_t;

  function automatic logic [PtrW-1:0] wrap(input logic [PtrW:0] index);
    return (index >= (PtrW + 1)'(Depth)) ? PtrW'(index - (PtrW + 1)'(Depth)) : PtrW'(index);
  endfunction

  function automatic next_t next_of(input logic [OrderW-1:0] order, input logic [LimitW-1:0] left,
                                    input logic [RegionOffW-1:0] t);
    next_t result;
    logic [OrderW-1:0] below;
    logic [OrderW-1:0] first;
    logic [RankW-1:0] rank;
    logic [RegionOffW-1:0] step;
    below = '0;
    for (int j = 1; j < OrderW; j++) begin
      below[j] = below[j-1] || order[j-1];
    end
    first = order & ~below;
    rank  = '0;
    for (int j = 0; j < OrderW; j++) begin
      if (first[j]) rank = rank | RankW'(j);
    end
    step = RegionOffW'(rank >> 1) + RegionOffW'(1);
    result.offset = rank[0] ? t - step : t + step;
    result.rest = order & ~first;
    result.last = (left <= LimitW'(1)) || (result.rest == '0);
    return result;
  endfunction

  // STATE
  slot_t [Depth-1:0] slot_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [UsedW-1:0] used_q;

  // HEAD
  // Every slot finds its next candidate, so the head select follows the priority search.
  next_t [Depth-1:0] next;
  slot_t head;
  logic [RegionOffW-1:0] head_offset;
  logic head_last;
  logic live;
  logic expired;
  logic fire;
  logic pop;
  logic advance;

  always_comb begin : p_next
    for (int s = 0; s < Depth; s++) begin
      next[s] = next_of(slot_q[s].order, slot_q[s].left, slot_q[s].trigger_line[RegionOffW-1:0]);
    end
  end

  assign head = slot_q[head_q];
  assign head_offset = next[head_q].offset;
  assign head_last = next[head_q].last;
  assign live = enable_i && !flush_i && (used_q != '0);
  assign expired = head.age >= age_limit_i;

  assign cand_valid_o = live && !expired;
  assign age_out_o = live && expired;
  assign fire = cand_valid_o && cand_ready_i;
  assign pop = live && (expired || (fire && head_last));
  assign advance = fire && !head_last;

  always_comb begin : p_cand
    cand_o = '0;
    cand_o.line = {head.trigger_line[LineW-1:RegionOffW], head_offset};
    cand_o.trigger_line = head.trigger_line;
    cand_o.region_2m = head.region_2m;
    cand_o.no_limit = 1'b0;
    cand_o.conf = SpatialConf;
    cand_o.fill = head.fill;
    cand_o.source = EngSpatial;
  end

  // PUSH
  // Room is counted before this cycle's pop, as in the other burst FIFOs.
  logic write;

  assign write  = push_i && enable_i && !flush_i && (used_q != UsedW'(Depth));
  assign drop_o = push_i && enable_i && !flush_i && (used_q == UsedW'(Depth));

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pointers
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else if (!enable_i || flush_i) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (pop) head_q <= wrap({1'b0, head_q} + 1'b1);
      if (write) tail_q <= wrap({1'b0, tail_q} + 1'b1);
      used_q <= used_q + UsedW'(write) - UsedW'(pop);
    end
  end

  // SLOTS
  always_ff @(posedge clk_i) begin : p_slots
    for (int s = 0; s < Depth; s++) begin
      if (tick_i && (slot_q[s].age != '1)) slot_q[s].age <= slot_q[s].age + 1'b1;
      if (advance && (head_q == PtrW'(s))) begin
        slot_q[s].order <= next[s].rest;
        slot_q[s].left  <= slot_q[s].left - 1'b1;
      end
      if (write && (tail_q == PtrW'(s))) begin
        slot_q[s].trigger_line <= trigger_line_i;
        slot_q[s].order <= order_i;
        slot_q[s].left <= limit_i;
        slot_q[s].region_2m <= region_2m_i;
        slot_q[s].fill <= fill_i;
        slot_q[s].age <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Depth));

  a_push_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> (order_i != '0) && (limit_i != '0));

  a_head_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live |-> (head.order != '0) && (head.left != '0));

  a_cand_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_o |-> cand_o.line[LineW-1:RegionOffW]
                   == cand_o.trigger_line[LineW-1:RegionOffW]
                   && cand_o.line != cand_o.trigger_line);

  a_cand_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_o && !cand_ready_i && enable_i && !flush_i
                   |=> age_out_o || flush_i || !enable_i || (cand_valid_o && $stable(
      cand_o
  )));

  a_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && drop_o));
`endif

endmodule
