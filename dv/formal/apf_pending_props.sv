// Pending-queue residence bound: every queued candidate leaves within the age limit.
module apf_pending_props
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  tick_i,
    input logic                                  flush_i,
    input logic [            AgeW-1:0]           age_limit_i,
    input logic                                  insert_i,
    input logic [Cfg.PendingEntries:0]           write_slot,
    input logic [Cfg.PendingEntries:0]           valid_q,
    // Entry ages and the tick phase, read only by the induction helpers of the proof
    input logic [Cfg.PendingEntries:0][AgeW-1:0] next_age_q,
    input logic [           TickW-1:0]           tick_count_q
);

  localparam int unsigned NumEntries = Cfg.PendingEntries + 1;  // with the spare slot
  localparam int unsigned WaitW = AgeW + TickW + 1;

  // An entry written between two ticks reaches age N at the N-th tick, so it
  // is gone after at most TickCycles * N cycles.
  logic [NumEntries-1:0] written;
  logic [NumEntries-1:0][WaitW-1:0] wait_q;  // cycles since the write
  logic [NumEntries-1:0][AgeW-1:0] limit_q;  // largest limit since the write
  logic [NumEntries-1:0][WaitW-1:0] bound;

  assign written = (insert_i && !flush_i) ? write_slot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      limit_q <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (written[i]) begin
          wait_q[i]  <= WaitW'(1);
          limit_q[i] <= age_limit_i;
        end else if (valid_q[i]) begin
          wait_q[i] <= wait_q[i] + 1'b1;
          if (age_limit_i > limit_q[i]) begin
            limit_q[i] <= age_limit_i;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      bound[i] = WaitW'(limit_q[i]) << $clog2(TickCycles);
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  // Induction helpers: an entry is at most one tick phase older than its age
  // in ticks, and its age after the next tick stays within the largest limit
  // since its write.
  for (genvar i = 0; i < NumEntries; i++) begin : g_age
    f_age_helper :
    assert property (@(posedge clk_i) !rst_ni || !valid_q[i] ||
                     (32'(wait_q[i]) + TickCycles <=
                      TickCycles * 32'(next_age_q[i]) + 32'(tick_count_q) + 1 &&
                      next_age_q[i] != '0 && next_age_q[i] <= limit_q[i]));
  end

  for (genvar i = 0; i < NumEntries; i++) begin : g_residence
    f_residence :
    assert property (@(posedge clk_i) !rst_ni || !valid_q[i] || wait_q[i] <= bound[i]);
  end
`else
  for (genvar i = 0; i < NumEntries; i++) begin : g_residence
    a_residence :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[i] |-> wait_q[i] <= bound[i]);
  end
`endif

endmodule
