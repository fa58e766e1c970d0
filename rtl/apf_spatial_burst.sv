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
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = (OrderW + GroupW - 1) / GroupW;
  localparam int unsigned PaddedW = Groups * GroupW;
  localparam int unsigned RankW = $clog2(PaddedW);

  typedef struct packed {
    logic [LineW-1:0] trigger_line;
    logic [RegionOffW-1:0] offset;  // candidate presented now
    logic [OrderW-1:0] rest;  // candidates after it
    logic [LimitW-1:0] left;  // candidates the count limit still allows, this one included
    logic region_2m;
    fill_e fill;
    logic [AgeW-1:0] age;
  } slot_t;

  typedef struct packed {
    logic [RegionOffW-1:0] offset;
    logic [OrderW-1:0]     rest;
  } pick_t;

  function automatic logic [PtrW-1:0] wrap(input logic [PtrW:0] index);
    return (index >= (PtrW + 1)'(Depth)) ? PtrW'(index - (PtrW + 1)'(Depth)) : PtrW'(index);
  endfunction

  function automatic logic [2:0] lowest8(input logic [GroupW-1:0] bits);
    for (int j = 0; j < GroupW; j++) begin
      if (bits[j]) return 3'(j);
    end
    return '0;
  endfunction

  // The first set bit is found by group and then within the group, so the search stays shallow.
  function automatic pick_t pick(input logic [OrderW-1:0] order, input logic [RegionOffW-1:0] t);
    pick_t result;
    logic [PaddedW-1:0] padded;
    logic [Groups-1:0] any;
    logic [GroupW-1:0] group_bits;
    logic [RankW-1:0] rank;
    logic [RegionOffW-1:0] step;
    padded = PaddedW'(order);
    for (int g = 0; g < Groups; g++) begin
      any[g] = |padded[g*GroupW+:GroupW];
    end
    rank = '0;
    rank[RankW-1:3] = (RankW - 3)'(lowest8(GroupW'(any)));
    group_bits = padded[rank[RankW-1:3]*GroupW+:GroupW];
    rank[2:0] = lowest8(group_bits);
    step = RegionOffW'(rank >> 1) + RegionOffW'(1);
    result.offset = rank[0] ? t - step : t + step;
    result.rest = order & ~(OrderW'(1) << rank);
    return result;
  endfunction

  // STATE
  slot_t [Depth-1:0] slot_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [UsedW-1:0] used_q;

  // HEAD
  // The candidate comes from flops, and the search for the next one runs beside it.
  slot_t head;
  pick_t head_next;
  logic live;
  logic expired;
  logic last;
  logic fire;
  logic pop;
  logic advance;

  assign head = slot_q[head_q];
  assign head_next = pick(head.rest, head.trigger_line[RegionOffW-1:0]);
  assign live = enable_i && !flush_i && (used_q != '0);
  assign expired = head.age >= age_limit_i;
  assign last = (head.left <= LimitW'(1)) || (head.rest == '0);

  assign cand_valid_o = live && !expired;
  assign age_out_o = live && expired;
  assign fire = cand_valid_o && cand_ready_i;
  assign pop = live && (expired || (fire && last));
  assign advance = fire && !last;

  always_comb begin : p_cand
    cand_o = '0;
    cand_o.line = {head.trigger_line[LineW-1:RegionOffW], head.offset};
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
  pick_t first;

  assign first = pick(order_i, trigger_line_i[RegionOffW-1:0]);

  always_ff @(posedge clk_i) begin : p_slots
    for (int s = 0; s < Depth; s++) begin
      if (tick_i && (slot_q[s].age != '1)) slot_q[s].age <= slot_q[s].age + 1'b1;
      if (advance && (head_q == PtrW'(s))) begin
        slot_q[s].offset <= head_next.offset;
        slot_q[s].rest   <= head_next.rest;
        slot_q[s].left   <= slot_q[s].left - 1'b1;
      end
      if (write && (tail_q == PtrW'(s))) begin
        slot_q[s].trigger_line <= trigger_line_i;
        slot_q[s].offset <= first.offset;
        slot_q[s].rest <= first.rest;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) live |-> head.left != '0);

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
