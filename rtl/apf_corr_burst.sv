// Burst FIFO of the correlation engine, holding up to two recorded lines a burst.
module apf_corr_burst
  import apf_pkg::*;
#(
    parameter int unsigned Depth = 4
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
    input logic              push_i,
    input logic  [LineW-1:0] first_i,
    input logic  [LineW-1:0] second_i,
    input logic              pair_i,    // second_i is a candidate too
    input fill_e             fill_i,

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

  typedef struct packed {
    logic [LineW-1:0] first;
    logic [LineW-1:0] second;
    logic             pair;
    fill_e            fill;
    logic [AgeW-1:0]  age;
  } slot_t;

  function automatic logic [PtrW-1:0] next_slot(input logic [PtrW-1:0] slot);
    return (slot == PtrW'(Depth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // STATE
  slot_t [Depth-1:0] slot_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [UsedW-1:0] used_q;
  logic second_q;  // the head burst has issued its first line

  // HEAD
  slot_t head;
  logic live;
  logic expired;
  logic fire;
  logic last;
  logic pop;

  assign head = slot_q[head_q];
  assign live = enable_i && !flush_i && (used_q != '0);
  assign expired = head.age >= age_limit_i;

  assign cand_valid_o = live && !expired;
  assign age_out_o = live && expired;
  assign fire = cand_valid_o && cand_ready_i;
  assign last = !head.pair || second_q;
  assign pop = live && (expired || (fire && last));

  // Recorded lines carry no region, so the trigger line is the line itself.
  always_comb begin : p_cand
    cand_o = '0;
    cand_o.line = second_q ? head.second : head.first;
    cand_o.trigger_line = cand_o.line;
    cand_o.region_2m = 1'b0;
    cand_o.no_limit = 1'b1;
    cand_o.conf = CorrConf;
    cand_o.fill = head.fill;
    cand_o.source = EngCorr;
  end

  // PUSH
  // Room is counted before this cycle's pop, as in the other burst FIFOs.
  logic open;
  logic write;

  assign open   = enable_i && !flush_i;
  assign write  = open && push_i && (used_q != UsedW'(Depth));
  assign drop_o = open && push_i && (used_q == UsedW'(Depth));

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pointers
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      used_q   <= '0;
      second_q <= 1'b0;
    end else if (!open) begin
      head_q   <= '0;
      tail_q   <= '0;
      used_q   <= '0;
      second_q <= 1'b0;
    end else begin
      if (pop) head_q <= next_slot(head_q);
      if (write) tail_q <= next_slot(tail_q);
      used_q <= used_q + UsedW'(write) - UsedW'(pop);
      if (pop) begin
        second_q <= 1'b0;
      end else if (fire) begin
        second_q <= 1'b1;
      end
    end
  end

  // SLOTS
  always_ff @(posedge clk_i) begin : p_slots
    for (int s = 0; s < Depth; s++) begin
      if (tick_i && (slot_q[s].age != '1)) slot_q[s].age <= slot_q[s].age + 1'b1;
    end
    if (write) begin
      slot_q[tail_q] <= '{
          first: first_i,
          second: second_i,
          pair: pair_i,
          fill: fill_i,
          age: '0
      };
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Depth));

  a_second_of_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && second_q |-> head.pair);

  a_cand_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_o && !cand_ready_i && open
                   |=> age_out_o || !open || (cand_valid_o && $stable(
      cand_o
  )));

  a_pair_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && pair_i |-> first_i != second_i);

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cand_valid_o, drop_o, age_out_o}
  ));
`endif

endmodule
