// Burst FIFO that expands queued bursts into one prefetch candidate a cycle.
module apf_burst
  import apf_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned NumWrites = 2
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

    // BURSTS IN, PORT 0 OLDEST
    input logic   [NumWrites-1:0] push_i,
    input burst_t [NumWrites-1:0] burst_i,

    // CANDIDATES OUT
    output logic  cand_valid_o,
    output cand_t cand_o,
    input  logic  cand_ready_i,

    // EVENTS
    output logic [$clog2(NumWrites+1)-1:0] drop_o,
    output logic                           age_out_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned UsedW = $clog2(Depth + 1);
  localparam int unsigned DropW = $clog2(NumWrites + 1);

  typedef struct packed {
    burst_t          burst;  // addr and count follow the next candidate
    logic [AgeW-1:0] age;
  } slot_t;

  function automatic logic [PtrW-1:0] wrap(input logic [PtrW:0] index);
    return (index >= (PtrW + 1)'(Depth)) ? PtrW'(index - (PtrW + 1)'(Depth)) : PtrW'(index);
  endfunction

  // STATE
  slot_t [Depth-1:0] slot_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [UsedW-1:0] used_q;

  // HEAD
  slot_t head;
  logic live;
  logic expired;
  logic fire;
  logic last;
  logic pop;
  logic advance;
  logic [Depth-1:0][PaW-1:0] next_addr;
  logic [Depth-1:0] next_inside;

  assign head = slot_q[head_q];
  assign live = enable_i && !flush_i && (used_q != '0);
  assign expired = head.age >= age_limit_i;

  assign cand_valid_o = live && !expired;
  assign age_out_o = live && expired;
  assign fire = cand_valid_o && cand_ready_i;

  // The next candidate and its region are computed ahead, so a burst leaves the FIFO together with
  // its last candidate and the next burst follows without a bubble. Every slot adds its own step,
  // so the head select follows the add instead of feeding it.
  always_comb begin : p_next
    for (int s = 0; s < Depth; s++) begin
      next_addr[s] = slot_q[s].burst.addr + PaW'(slot_q[s].burst.step);
      next_inside[s] = same_region(line_of(next_addr[s]), slot_q[s].burst.trigger_line,
                                   slot_q[s].burst.region_2m);
    end
  end

  assign last = (head.burst.count <= DegW'(1)) || !next_inside[head_q];

  assign pop = live && (expired || (fire && last));
  assign advance = fire && !last;

  always_comb begin : p_cand
    cand_o = '0;
    cand_o.line = line_of(head.burst.addr);
    cand_o.trigger_line = head.burst.trigger_line;
    cand_o.region_2m = head.burst.region_2m;
    cand_o.no_limit = 1'b0;
    cand_o.conf = head.burst.conf;
    cand_o.fill = head.burst.fill;
    cand_o.source = head.burst.source;
  end

  // PUSH
  // Room is counted before this cycle's pop, so a full FIFO drops every push of the cycle.
  logic [NumWrites-1:0] write;
  logic [NumWrites-1:0][PtrW-1:0] write_slot;
  logic [UsedW-1:0] accepted;
  logic [DropW-1:0] dropped;

  always_comb begin : p_push
    logic [UsedW-1:0] room;
    room = UsedW'(Depth) - used_q;
    write = '0;
    write_slot = '0;
    accepted = '0;
    dropped = '0;
    for (int k = 0; k < NumWrites; k++) begin
      if (push_i[k]) begin
        if (accepted < room) begin
          write[k] = 1'b1;
          write_slot[k] = wrap({1'b0, tail_q} + (PtrW + 1)'(accepted));
          accepted = accepted + 1'b1;
        end else begin
          dropped = dropped + 1'b1;
        end
      end
    end
    if (!enable_i || flush_i) begin
      write = '0;
      accepted = '0;
      dropped = '0;
    end
  end

  assign drop_o = dropped;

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
      tail_q <= wrap({1'b0, tail_q} + (PtrW + 1)'(accepted));
      used_q <= used_q + accepted - UsedW'(pop);
    end
  end

  // SLOTS
  always_ff @(posedge clk_i) begin : p_slots
    for (int s = 0; s < Depth; s++) begin
      if (tick_i && (slot_q[s].age != '1)) slot_q[s].age <= slot_q[s].age + 1'b1;
    end
    for (int s = 0; s < Depth; s++) begin
      if (advance && (head_q == PtrW'(s))) begin
        slot_q[s].burst.addr  <= next_addr[s];
        slot_q[s].burst.count <= slot_q[s].burst.count - 1'b1;
      end
    end
    for (int k = 0; k < NumWrites; k++) begin
      if (write[k]) begin
        slot_q[write_slot[k]].burst <= burst_i[k];
        slot_q[write_slot[k]].age   <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Depth));

  a_cand_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> same_region(
      cand_o.line, cand_o.trigger_line, cand_o.region_2m
  ));

  a_cand_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_o && !cand_ready_i && enable_i && !flush_i
                   |=> age_out_o || flush_i || !enable_i || (cand_valid_o && $stable(
      cand_o
  )));

  a_cand_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> head.burst.count != '0);

  // An engine pushes only a burst whose first candidate lies in its region
  for (genvar k = 0; k < NumWrites; k++) begin : g_push_checks
    a_push_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[k] |-> burst_i[k].count != '0);

    a_push_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[k] |-> same_region(
        line_of(burst_i[k].addr), burst_i[k].trigger_line, burst_i[k].region_2m
    ));
  end

  a_drop_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(drop_o) + 32'(accepted) <= 32'($countones(
      push_i
  )));

  a_head_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q != '0) |-> same_region(
      line_of(head.burst.addr), head.burst.trigger_line, head.burst.region_2m
  ));
`endif

endmodule
