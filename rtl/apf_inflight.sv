// In-flight table that holds a token for each issued prefetch until its fill done.
module apf_inflight
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumEntries = Cfg.InflightEntries,
    localparam int unsigned SlotW = (NumEntries > 1) ? $clog2(NumEntries) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input logic tick_i,
    input logic flush_i,
    input logic [AgeW-1:0] timeout_i,

    // CHECK
    input  logic [LineW-1:0] check_line_i,
    output logic             check_hit_o,

    // ALLOCATION
    output logic [OutstandW-1:0] count_o,
    input  logic                 alloc_i,
    input  logic [    LineW-1:0] alloc_line_i,
    output logic [    SlotW-1:0] alloc_slot_o,

    // HANDSHAKE
    input logic             accept_i,
    input logic [SlotW-1:0] accept_slot_i,

    // FILL DONE
    input  logic             fill_i,
    input  logic [LineW-1:0] fill_line_i,
    output logic             spurious_o,

    // TIMEOUT
    output logic [OutstandW-1:0] timeout_o  // entries that expired on the last tick
);

  localparam int unsigned TallyW = $clog2(NumEntries + 1);

  if (NumEntries < 1 || NumEntries > MaxInflight) begin : g_bad_entries
    $error("apf_inflight needs 1 to MaxInflight entries");
  end

  // ENTRIES
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] accepted_q;  // the L2 has taken the request
  logic [NumEntries-1:0] expired_q;  // timeout already counted
  logic [NumEntries-1:0][LineW-1:0] line_q;
  logic [NumEntries-1:0][AgeW-1:0] next_age_q;  // age after the next tick, saturating
  logic [NumEntries-1:0] expire_q;  // expired on the last tick
  logic [OutstandW-1:0] count_q;
  logic recent_accept_q;
  logic [SlotW-1:0] recent_accept_slot_q;

  // CHECK
  logic [NumEntries-1:0] check_match;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      check_match[i] = valid_q[i] && line_q[i] == check_line_i;
    end
  end

  assign check_hit_o = |check_match;

  // FREE SLOT
  // The lowest free entry takes the line and age of the request being loaded
  // in every cycle, so the entry data is written without waiting for the load
  // decision. Only the valid bit waits for it.
  logic [NumEntries-1:0] free_slot;

  always_comb begin
    alloc_slot_o = '0;
    free_slot    = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        alloc_slot_o = SlotW'(i);
        free_slot    = '0;
        free_slot[i] = 1'b1;
      end
    end
  end

  // FILL DONE
  // The fill done was seen at the port one cycle earlier. An entry whose
  // handshake was in that same port cycle was not yet held by the L2, so it
  // is left out of the lookup.
  logic [NumEntries-1:0] fill_hit;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      fill_hit[i] = fill_i && valid_q[i] && accepted_q[i] && line_q[i] == fill_line_i &&
          !(recent_accept_q && recent_accept_slot_q == SlotW'(i));
    end
  end

  assign spurious_o = fill_i && !(|fill_hit);

  // COUNT
  // Flush leaves only the entry of the output register, which is the one
  // entry not yet taken by the L2.
  logic held;
  logic [OutstandW-1:0] count_d;

  assign held = |(valid_q & ~accepted_q);

  always_comb begin
    if (flush_i) begin
      count_d = OutstandW'(held);
    end else begin
      count_d = count_q + OutstandW'(alloc_i) - OutstandW'(|fill_hit);
    end
  end

  assign count_o = count_q;

  // TIMEOUT
  // Entries that expire on one tick are counted together, a cycle after the
  // tick. The count is taken from the registered expiry bits, because the
  // adder tree does not fit behind the age compare in the tick cycle.
  logic [NumEntries-1:0] expire;
  logic [TallyW-1:0] expire_count;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      expire[i] = tick_i && valid_q[i] && !expired_q[i] && next_age_q[i] >= timeout_i;
    end
  end

  always_comb begin
    expire_count = '0;
    for (int i = 0; i < NumEntries; i++) begin
      expire_count = expire_count + TallyW'(expire_q[i]);
    end
  end

  assign timeout_o = OutstandW'(expire_count);

  // CONTROL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q              <= '0;
      accepted_q           <= '0;
      expired_q            <= '0;
      count_q              <= '0;
      recent_accept_q      <= 1'b0;
      recent_accept_slot_q <= '0;
      expire_q             <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (alloc_i && free_slot[i]) begin
          valid_q[i]    <= 1'b1;
          accepted_q[i] <= 1'b0;
          expired_q[i]  <= 1'b0;
        end else begin
          if (fill_hit[i] || (flush_i && accepted_q[i])) begin
            valid_q[i] <= 1'b0;
          end
          if (accept_i && accept_slot_i == SlotW'(i)) begin
            accepted_q[i] <= 1'b1;
          end
          if (expire[i]) begin
            expired_q[i] <= 1'b1;
          end
        end
      end
      count_q              <= count_d;
      recent_accept_q      <= accept_i;
      recent_accept_slot_q <= accept_slot_i;
      expire_q             <= expire;
    end
  end

  // ENTRY DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumEntries; i++) begin
      if (free_slot[i]) begin
        line_q[i]     <= alloc_line_i;
        next_age_q[i] <= AgeW'(1);
      end else if (tick_i && next_age_q[i] != '1) begin
        next_age_q[i] <= next_age_q[i] + AgeW'(1);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumEntries-1:0] alloc_match;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      alloc_match[i] = valid_q[i] && line_q[i] == alloc_line_i;
    end
  end

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == $countones(valid_q));

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= NumEntries);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i |-> !valid_q[alloc_slot_o] && 32'(count_q) < NumEntries);

  a_alloc_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_match == '0);

  a_one_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(valid_q & ~accepted_q));

  a_accept_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_i |-> valid_q[accept_slot_i] && !accepted_q[accept_slot_i]);

  a_fill_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fill_hit));

  a_no_alloc_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flush_i && alloc_i));

  for (genvar i = 0; i < NumEntries; i++) begin : g_unique
    for (genvar j = i + 1; j < NumEntries; j++) begin : g_pair
      a_lines_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));
    end
  end
`endif

endmodule
