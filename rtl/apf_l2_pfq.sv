// Prefetch queue of one L2 bank, with the age limit and the engine-reset drain.
module apf_l2_pfq
  import apf_pkg::AgeW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type PrefetchT = l2_prefetch_t,
    localparam int unsigned CountW = $clog2(Cfg.PrefetchEntries + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // SETTINGS
    input logic            tick_i,       // one cycle in 16
    input logic [AgeW-1:0] age_limit_i,  // ticks
    input logic            flush_i,      // busy, every head leaves as a drop
    input logic            discard_i,    // engine in reset, every entry is removed

    // PUSH
    input  logic     push_i,
    input  PrefetchT push_prefetch_i,
    output logic     space_o,          // a free entry

    // HEAD
    output logic     head_valid_o,
    output PrefetchT head_o,
    output logic     head_aged_o,   // at the age limit, or any age during a flush
    input  logic     pop_i,

    // STATUS
    output logic [CountW-1:0] removed_o,  // entries removed by an engine reset this cycle
    output logic              empty_o
);

  localparam int unsigned Depth = Cfg.PrefetchEntries;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  if (Depth < 1) begin : g_bad_depth
    $error("apf_l2_pfq needs at least one entry");
  end

  function automatic logic [PtrW-1:0] next_slot(input logic [PtrW-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + PtrW'(1);
  endfunction

  // STATE
  PrefetchT [Depth-1:0] entry_q;
  logic [Depth-1:0][AgeW-1:0] age_q;  // ticks since the write, saturating
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  logic pushed;
  logic popped;

  assign pushed = push_i && space_o && !discard_i;
  assign popped = pop_i && head_valid_o;

  // HEAD
  assign space_o = count_q < CountW'(Depth);
  assign empty_o = count_q == '0;
  assign head_valid_o = count_q != '0;
  assign head_o = entry_q[read_ptr_q];
  assign head_aged_o = head_valid_o && (flush_i || age_q[read_ptr_q] >= age_limit_i);

  // An engine reset removes every entry that does not issue in the same cycle
  assign removed_o = discard_i ? count_q - CountW'(popped) : '0;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (discard_i) begin
      read_ptr_q <= write_ptr_q;
      count_q <= '0;
    end else begin
      if (pushed) begin
        write_ptr_q <= next_slot(write_ptr_q);
      end
      if (popped) begin
        read_ptr_q <= next_slot(read_ptr_q);
      end
      count_q <= count_q + CountW'(pushed) - CountW'(popped);
    end
  end

  // ENTRIES
  // A tick in the cycle of the write does not count, so an entry reaches age N at the N-th tick
  // after it.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (pushed && write_ptr_q == PtrW'(i)) begin
        entry_q[i] <= push_prefetch_i;
        age_q[i]   <= '0;
      end else if (tick_i && age_q[i] != '1) begin
        age_q[i] <= age_q[i] + AgeW'(1);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> space_o);

  a_push_outside_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !discard_i);

  a_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {space_o, head_valid_o, head_aged_o, removed_o}
  ));

  // Every prefetch taken leaves exactly once, issued at the head or removed by an engine reset.
  // A head issued while aged is the drop op that owes its fill done.
  int unsigned taken_q;
  int unsigned left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 0;
      left_q  <= 0;
    end else begin
      taken_q <= taken_q + 32'(pushed);
      left_q  <= left_q + 32'(popped) + 32'(removed_o);
    end
  end

  a_each_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q - left_q == 32'(count_q));

  // A raise of the limit may bring an aged head back below it
  a_aged_head_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_aged_o && !pop_i && !discard_i && !flush_i
                   |=> head_aged_o || (age_limit_i > $past(
      age_limit_i
  )));

  a_flush_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && head_valid_o |-> head_aged_o);
`endif

endmodule
