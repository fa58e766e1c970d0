// Training front end with the epoch count, the recent-line filter and the intake FIFOs.
module apf_train
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type TrainT = train_lane_t
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // TRAINING PORT
    input TrainT [NumLanes-1:0] train_i,

    // Only the engine enables and the epoch length are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input settings_t settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // STAGE 1 AND STRIDE
    output obs_t [NumLanes-1:0] lanes_s0_o,
    output logic [NumLanes-1:0] epoch_end_o,
    output obs_t [NumLanes-1:0] stride_obs_o,

    // INTAKE
    input  logic [  NumLanes-1:0]      covered_i,
    output logic [NumEngines-1:0][1:0] intake_valid_o,  // k-th oldest entry of each FIFO
    output obs_t [NumEngines-1:0][1:0] intake_o,
    // The stride engine has no intake FIFO, so its pop bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumEngines-1:0][1:0] intake_pop_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output train_events_t events_o
);

  localparam int unsigned FilterEntries = Cfg.FilterEntries;
  localparam int unsigned FilterPtrW = (FilterEntries > 1) ? $clog2(FilterEntries) : 1;
  localparam logic [FilterPtrW-1:0] FilterLast = FilterPtrW'(FilterEntries - 1);
  localparam int unsigned IntakeDepth = Cfg.IntakeDepth;
  localparam int unsigned IntakeCountW = $clog2(IntakeDepth + 1);
  localparam logic [EpochW-1:0] FlipIndex = EpochW'(GenFlipAccess);

  // Both lanes may write the filter in one cycle, so it needs two slots.
  if (FilterEntries < 2) begin : g_bad_filter
    $error("apf_train needs at least two filter entries");
  end

  if (NumLanes != 2) begin : g_bad_lanes
    $error("apf_train is written for two training lanes");
  end

  function automatic logic [FilterPtrW-1:0] next_entry(input logic [FilterPtrW-1:0] entry);
    return (entry == FilterLast) ? '0 : entry + FilterPtrW'(1);
  endfunction

  // INPUT REGISTER
  access_e [NumLanes-1:0] port_kind;

  // Kind 3 must not be sent and counts as a hit
  for (genvar i = 0; i < NumLanes; i++) begin : g_port_kind
    access_e sent;
    assign sent = access_e'(train_i[i].kind);
    assign port_kind[i] = (sent == AccRsvd) ? AccHit : sent;
  end

  obs_t [NumLanes-1:0] lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else begin
      for (int i = 0; i < NumLanes; i++) begin
        lane_q[i].valid <= train_i[i].valid;
        if (train_i[i].valid) begin
          lane_q[i].pc         <= train_i[i].pc;
          lane_q[i].addr       <= train_i[i].addr;
          lane_q[i].kind       <= port_kind[i];
          lane_q[i].large_page <= train_i[i].large_page;
        end
      end
    end
  end

  logic valid0;
  logic valid1;

  assign valid0 = lane_q[0].valid;
  assign valid1 = lane_q[1].valid;

  // EPOCH COUNT
  logic [EpochW-1:0] count_q;  // accesses already in this epoch
  logic [EpochW-1:0] count_plus1;
  logic [EpochW-1:0] count_plus2;
  logic reach_plus1;
  logic reach_plus2;
  logic end0;
  logic end1;

  assign count_plus1 = count_q + EpochW'(1);
  assign count_plus2 = count_q + EpochW'(2);
  assign reach_plus1 = count_plus1 >= settings_i.epoch_length;
  assign reach_plus2 = count_plus2 >= settings_i.epoch_length;

  // Lane 1 starts the next epoch after lane 0 ends one, and the minimum
  // length keeps it from ending that epoch too.
  assign end0 = valid0 && reach_plus1;
  assign end1 = valid1 && !end0 && (valid0 ? reach_plus2 : reach_plus1);

  // GENERATION STAMP
  logic gen_q;
  logic first_epoch_q;  // no flip until the first epoch has ended
  logic flip0;
  logic flip1;
  logic gen0;
  logic gen1;

  assign flip0 = valid0 && !first_epoch_q && count_q == FlipIndex;
  assign flip1 = valid1 && !end0 && !first_epoch_q &&
      (valid0 ? count_plus1 == FlipIndex : count_q == FlipIndex);
  assign gen0 = gen_q ^ flip0;
  assign gen1 = gen0 ^ flip1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      gen_q         <= 1'b0;
      first_epoch_q <= 1'b1;
    end else begin
      if (end0) begin
        count_q <= EpochW'(valid1);
      end else if (end1) begin
        count_q <= '0;
      end else if (valid0 && valid1) begin
        count_q <= count_plus2;
      end else if (valid0 || valid1) begin
        count_q <= count_plus1;
      end
      gen_q <= gen1;
      if (end0 || end1) begin
        first_epoch_q <= 1'b0;
      end
    end
  end

  // STAGE 1 OUTPUTS
  always_comb begin
    lanes_s0_o        = lane_q;
    lanes_s0_o[0].gen = gen0;
    lanes_s0_o[1].gen = gen1;
  end

  assign epoch_end_o = {end1, end0};

  // RECENT-LINE FILTER
  logic [FilterEntries-1:0][LineW-1:0] filter_line_q;
  logic [FilterEntries-1:0] filter_valid_q;
  logic [FilterPtrW-1:0] filter_ptr_q;  // oldest entry
  logic [LineW-1:0] line0;
  logic [LineW-1:0] line1;
  logic [FilterEntries-1:0] match0;
  logic [FilterEntries-1:0] match1;
  logic same_line;
  logic survive0;
  logic survive1;

  assign line0 = line_of(lane_q[0].addr);
  assign line1 = line_of(lane_q[1].addr);

  for (genvar j = 0; j < FilterEntries; j++) begin : g_filter_match
    assign match0[j] = filter_valid_q[j] && filter_line_q[j] == line0;
    assign match1[j] = filter_valid_q[j] && filter_line_q[j] == line1;
  end

  // Lane 1 sees the filter as lane 0 leaves it, so the entry that a surviving
  // lane 0 replaces no longer counts. This keeps the result a function of the
  // access order alone, however the accesses are paired into cycles.
  logic [FilterEntries-1:0] oldest;
  logic hit1_other;

  for (genvar j = 0; j < FilterEntries; j++) begin : g_oldest
    assign oldest[j] = filter_ptr_q == FilterPtrW'(j);
  end

  assign hit1_other = |(match1 & ~oldest);
  assign same_line  = valid0 && line1 == line0;
  assign survive0   = valid0 && !(|match0);
  assign survive1   = valid1 && !same_line && !hit1_other && !(|(match1 & oldest) && !survive0);

  // FILTER WRITE
  logic [FilterPtrW-1:0] filter_ptr_plus1;
  logic [FilterPtrW-1:0] filter_ptr_plus2;
  logic [FilterPtrW-1:0] slot1;
  logic [FilterEntries-1:0] write0;
  logic [FilterEntries-1:0] write1;

  assign filter_ptr_plus1 = next_entry(filter_ptr_q);
  assign filter_ptr_plus2 = next_entry(filter_ptr_plus1);
  assign slot1 = survive0 ? filter_ptr_plus1 : filter_ptr_q;

  for (genvar j = 0; j < FilterEntries; j++) begin : g_filter_write
    assign write0[j] = survive0 && oldest[j];
    assign write1[j] = survive1 && slot1 == FilterPtrW'(j);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
      filter_ptr_q   <= '0;
    end else begin
      filter_valid_q <= filter_valid_q | write0 | write1;
      if (survive0 && survive1) begin
        filter_ptr_q <= filter_ptr_plus2;
      end else if (survive0 || survive1) begin
        filter_ptr_q <= filter_ptr_plus1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < FilterEntries; j++) begin
      if (write0[j]) begin
        filter_line_q[j] <= line0;
      end else if (write1[j]) begin
        filter_line_q[j] <= line1;
      end
    end
  end

  // STRIDE OBSERVATIONS
  logic [NumLanes-1:0] survive;
  obs_t [NumLanes-1:0] stride_q;

  assign survive = {survive1, survive0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stride_q <= '0;
    end else begin
      for (int i = 0; i < NumLanes; i++) begin
        stride_q[i].valid <= survive[i] && settings_i.engine[EngStride].enable;
        if (lanes_s0_o[i].valid) begin
          stride_q[i].pc         <= lanes_s0_o[i].pc;
          stride_q[i].addr       <= lanes_s0_o[i].addr;
          stride_q[i].kind       <= lanes_s0_o[i].kind;
          stride_q[i].large_page <= lanes_s0_o[i].large_page;
          stride_q[i].gen        <= lanes_s0_o[i].gen;
        end
      end
    end
  end

  assign stride_obs_o = stride_q;

  // INTAKE DECISION
  // The push decision is taken with the enable in force for the access and
  // then waits with the survivor for the stride engine's covered mark.
  logic [NumEngines-1:0][NumLanes-1:0] decide;
  logic [NumEngines-1:0][NumLanes-1:0] decide_s2_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the stride row stays zero
  logic [NumEngines-1:0][NumLanes-1:0] decide_s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  obs_t [NumLanes-1:0] intake_s3_q;

  assign decide[EngStride] = '0;

  for (genvar e = 1; e < NumEngines; e++) begin : g_decide
    for (genvar i = 0; i < NumLanes; i++) begin : g_lane
      logic kind_taken;
      assign kind_taken = (e == EngSpatial) ||
          lanes_s0_o[i].kind == AccMiss || lanes_s0_o[i].kind == AccPfHit;
      assign decide[e][i] = survive[i] && kind_taken && settings_i.engine[e].enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_s2_q <= '0;
      decide_s3_q <= '0;
      intake_s3_q <= '0;
    end else begin
      decide_s2_q <= decide;
      decide_s3_q <= decide_s2_q;
      for (int i = 0; i < NumLanes; i++) begin
        if (decide_s2_q[EngStream][i] || decide_s2_q[EngSpatial][i] || decide_s2_q[EngCorr][i]) begin
          intake_s3_q[i] <= stride_q[i];
        end
      end
    end
  end

  // INTAKE FIFOS
  assign intake_valid_o[EngStride] = '0;
  assign intake_o[EngStride] = '0;
  assign events_o.intake_drop[EngStride] = '0;

  for (genvar e = 1; e < NumEngines; e++) begin : g_intake
    logic [NumLanes-1:0] push;
    logic [NumLanes-1:0] accepted;
    logic [NumLanes-1:0] dropped;
    logic [1:0] head_valid;
    obs_t [1:0] head;
    // Occupancy is not needed by the front end.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [IntakeCountW-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = decide_s3_q[e] & ~covered_i;

    apf_fifo #(
        .T      (obs_t),
        .Depth  (IntakeDepth),
        .NumPush(NumLanes),
        .NumPop (2)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .push_i    (push),
        .data_i    (intake_s3_q),
        .accepted_o(accepted),
        .valid_o   (head_valid),
        .data_o    (head),
        .pop_i     (intake_pop_i[e]),
        .count_o   (count)
    );

    assign dropped = push & ~accepted;
    assign intake_valid_o[e] = head_valid;

    always_comb begin
      intake_o[e] = head;
      for (int k = 0; k < 2; k++) begin
        intake_o[e][k].valid = head_valid[k];
      end
    end

    assign events_o.intake_drop[e] = {1'b0, dropped[0]} + {1'b0, dropped[1]};
  end

  // EVENTS
  assign events_o.demand = {1'b0, valid0} + {1'b0, valid1};
  assign events_o.filtered = {1'b0, valid0 && !survive0} + {1'b0, valid1 && !survive1};
  assign events_o.epoch = end0 || end1;

  // ASSERTIONS
`ifndef SYNTHESIS
  obs_t [NumLanes-1:0] s0_past_q;

  always_ff @(posedge clk_i) begin
    s0_past_q <= lanes_s0_o;
  end

  a_one_epoch_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(epoch_end_o));

  for (genvar i = 0; i < NumLanes; i++) begin : g_lane_checks
    a_epoch_end_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_end_o[i] |-> lanes_s0_o[i].valid);

    a_stride_from_s0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stride_obs_o[i].valid |-> s0_past_q[i].valid &&
                     stride_obs_o[i].pc == s0_past_q[i].pc &&
                     stride_obs_o[i].addr == s0_past_q[i].addr);
  end

  // Generation reference from the epoch ends alone
  logic [EpochW-1:0] check_index_q;
  logic check_started_q;
  logic check_gen_q;
  logic [EpochW-1:0] check_index1;
  logic check_started1;
  logic check_prev_gen1;
  logic check_flip0;
  logic check_flip1;

  assign check_index1 = epoch_end_o[0] ? '0 : check_index_q + EpochW'(valid0);
  assign check_started1 = check_started_q || epoch_end_o[0];
  assign check_prev_gen1 = valid0 ? gen0 : check_gen_q;
  assign check_flip0 = check_started_q && check_index_q == FlipIndex;
  assign check_flip1 = check_started1 && check_index1 == FlipIndex;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_index_q   <= '0;
      check_started_q <= 1'b0;
      check_gen_q     <= 1'b0;
    end else begin
      if (epoch_end_o[1]) begin
        check_index_q <= '0;
      end else begin
        check_index_q <= check_index1 + EpochW'(valid1);
      end
      check_started_q <= check_started_q || (|epoch_end_o);
      if (valid1) begin
        check_gen_q <= gen1;
      end else if (valid0) begin
        check_gen_q <= gen0;
      end
    end
  end

  a_gen_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid0 |-> (gen0 != check_gen_q) == check_flip0);

  a_gen_lane1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid1 |-> (gen1 != check_prev_gen1) == check_flip1);

  // Filter contents are unique
  logic filter_duplicate;

  always_comb begin
    filter_duplicate = 1'b0;
    for (int a = 0; a < FilterEntries; a++) begin
      for (int b = a + 1; b < FilterEntries; b++) begin
        if (filter_valid_q[a] && filter_valid_q[b] && filter_line_q[a] == filter_line_q[b]) begin
          filter_duplicate = 1'b1;
        end
      end
    end
  end

  a_filter_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !filter_duplicate);

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({events_o, epoch_end_o}));
`endif

endmodule
