// Per-bank event FIFOs merged by round robin onto the feedback port.
module apf_l2_event_merge
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type event_t = l2_event_t,
    localparam int unsigned NumBanks = Cfg.Banks,
    localparam int unsigned NumPush = MaxEventsPerOp,
    localparam int unsigned CountW = $clog2(Cfg.EventEntries + 1)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // BANKS
    // An op's events go in index order, so a fill done at index 0 leaves ahead of an evicted
    // unused at index 1.
    input logic [NumBanks-1:0][NumPush-1:0] event_valid_i,
    input event_t [NumBanks-1:0][NumPush-1:0] event_i,
    input logic [NumBanks-1:0][CountW-1:0] reserved_i,  // held by ops in the pipeline
    output logic [NumBanks-1:0][CountW-1:0] open_o,  // neither full nor reserved
    output logic [NumBanks-1:0] prefetch_room_o,  // at least EventMargin open
    output logic prefetch_room_all_o,

    // FEEDBACK PORT
    output event_t feedback_o
);

  localparam int unsigned Depth = Cfg.EventEntries;
  localparam int unsigned Margin = Cfg.EventMargin;

  if (Margin > Depth) begin : g_bad_margin
    $error("apf_l2_event_merge needs a margin of at most its depth");
  end

  // BANK FIFOS
  logic [NumBanks-1:0] head_valid;
  event_t [NumBanks-1:0] head;
  logic [NumBanks-1:0] pop;
  logic [NumBanks-1:0][NumPush-1:0] accepted;
  logic [NumBanks-1:0][CountW-1:0] count;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    apf_fifo #(
        .T      (event_t),
        .Depth  (Depth),
        .NumPush(NumPush),
        .NumPop (1)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .push_i    (event_valid_i[b]),
        .data_i    (event_i[b]),
        .accepted_o(accepted[b]),
        .valid_o   (head_valid[b]),
        .data_o    (head[b]),
        .pop_i     (pop[b]),
        .count_o   (count[b])
    );

    assign open_o[b] = CountW'(Depth) - count[b] - reserved_i[b];
    assign prefetch_room_o[b] = open_o[b] >= CountW'(Margin);
  end

  // ROUND ROBIN
  // The port has no ready, so the arbiter's output register is only a pipeline stage.
  logic   feedback_valid;
  event_t feedback;

  apf_l2_rr_arbiter #(
      .T        (event_t),
      .NumInputs(NumBanks)
  ) u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(head_valid),
      .data_i (head),
      .ready_o(pop),
      .valid_o(feedback_valid),
      .data_o (feedback),
      .ready_i(1'b1)
  );

  // An idle port shows zeros rather than the last event
  always_comb begin
    feedback_o = feedback_valid ? feedback : '0;
    feedback_o.valid = feedback_valid;
  end

  // PREFETCH BACKPRESSURE
  assign prefetch_room_all_o = &prefetch_room_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The banks reserve their event space, so an event never finds its FIFO full
  a_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted == event_valid_i);

  // Entries held and reserved never exceed the FIFO
  for (genvar b = 0; b < NumBanks; b++) begin : g_reserved
    a_reserved_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     {1'b0, count[b]} + {1'b0, reserved_i[b]} <= (CountW + 1)'(Depth));

    a_push_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        event_valid_i[b]
    ) <= int'(reserved_i[b]));
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_pushed
    for (genvar k = 0; k < NumPush; k++) begin : g_event
      a_pushed_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       event_valid_i[b][k] |-> event_i[b][k].valid);
    end
  end

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop));

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid != '0 |=> feedback_o.valid);

  for (genvar b = 0; b < NumBanks; b++) begin : g_fair
    // A waiting bank is served within NumBanks cycles
    a_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     head_valid[b] |-> ##[0:NumBanks-1] pop[b]);
  end
`endif

endmodule
