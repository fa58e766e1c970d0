// Training-port properties: both lanes are taken every cycle and every survivor reaches the stride engine.
module apf_train_props
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input train_lane_t [NumLanes-1:0] train_i,
    input settings_t settings_i,
    input obs_t [NumLanes-1:0] lanes_s0_o,
    input obs_t [NumLanes-1:0] stride_obs_o,
    input train_events_t events_o,
    // Filter state, read only by the induction helper of the proof
    input logic [Cfg.FilterEntries-1:0][LineW-1:0] filter_line_q,
    input logic [Cfg.FilterEntries-1:0] filter_valid_q,
    input logic [(Cfg.FilterEntries > 1 ? $clog2(Cfg.FilterEntries) : 1)-1:0] filter_ptr_q
);

  localparam int unsigned FilterEntries = Cfg.FilterEntries;

  // PORT COPY
  train_lane_t [NumLanes-1:0] port_q;  // lanes presented one cycle ago
  train_lane_t [NumLanes-1:0] port_qq;  // two cycles ago
  logic [NumLanes-1:0] survive_q;
  logic stride_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q  <= '0;
      port_qq <= '0;
    end else begin
      port_q  <= train_i;
      port_qq <= port_q;
    end
  end

  function automatic logic lane_matches(input obs_t obs, input train_lane_t lane);
    access_e kind;
    kind = (lane.kind == AccRsvd) ? AccHit : lane.kind;
    return obs.valid == lane.valid && (!lane.valid || (obs.pc == lane.pc &&
        obs.addr == lane.addr && obs.kind == kind && obs.large_page == lane.large_page));
  endfunction

  // RECENT-LINE FILTER MODEL
  // Surviving lines, newest first. Lane 1 is compared with the list that lane 0 left.
  logic [FilterEntries-1:0] model_valid_q;
  logic [FilterEntries-1:0][LineW-1:0] model_line_q;
  logic [FilterEntries-1:0] after0_valid;
  logic [FilterEntries-1:0][LineW-1:0] after0_line;
  logic [NumLanes-1:0][LineW-1:0] port_line;
  logic [NumLanes-1:0] survive;

  always_comb begin
    for (int i = 0; i < NumLanes; i++) begin
      port_line[i] = line_of(port_q[i].addr);
    end
    survive[0] = port_q[0].valid;
    for (int j = 0; j < FilterEntries; j++) begin
      if (model_valid_q[j] && model_line_q[j] == port_line[0]) survive[0] = 1'b0;
    end
    after0_valid = model_valid_q;
    after0_line  = model_line_q;
    if (survive[0]) begin
      after0_valid = {model_valid_q, 1'b1};
      after0_line  = {model_line_q, port_line[0]};
    end
    survive[1] = port_q[1].valid && !(port_q[0].valid && port_line[0] == port_line[1]);
    for (int j = 0; j < FilterEntries; j++) begin
      if (after0_valid[j] && after0_line[j] == port_line[1]) survive[1] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q   <= '0;
      survive_q       <= '0;
      stride_enable_q <= 1'b0;
    end else begin
      model_valid_q   <= survive[1] ? {after0_valid, 1'b1} : after0_valid;
      survive_q       <= survive;
      stride_enable_q <= settings_i.engine[EngStride].enable;
    end
  end

  always_ff @(posedge clk_i) begin
    model_line_q <= survive[1] ? {after0_line, port_line[1]} : after0_line;
  end

  // CHECKS
  logic [NumLanes-1:0] taken;
  logic [NumLanes-1:0] to_stride;
  logic counts_ok;

  always_comb begin
    for (int i = 0; i < NumLanes; i++) begin
      taken[i] = lane_matches(lanes_s0_o[i], port_q[i]);
      to_stride[i] = stride_obs_o[i].valid == (survive_q[i] && stride_enable_q) &&
          (!stride_obs_o[i].valid || (stride_obs_o[i].pc == port_qq[i].pc &&
          stride_obs_o[i].addr == port_qq[i].addr &&
          stride_obs_o[i].large_page == port_qq[i].large_page));
    end
    counts_ok = 32'(events_o.demand) == 32'(port_q[0].valid) + 32'(port_q[1].valid) &&
        32'(events_o.filtered) == 32'(port_q[0].valid && !survive[0]) +
        32'(port_q[1].valid && !survive[1]);
  end

  // ASSERTIONS
`ifdef FORMAL
  // Induction helper: the model's k-th newest line sits k + 1 entries behind
  // the design's write pointer.
  logic filter_same;

  always_comb begin
    filter_same = 1'b1;
    for (int k = 0; k < FilterEntries; k++) begin
      int unsigned slot;
      slot = (32'(filter_ptr_q) + 2 * FilterEntries - 1 - k) % FilterEntries;
      if (model_valid_q[k] != filter_valid_q[slot] ||
          (model_valid_q[k] && model_line_q[k] != filter_line_q[slot])) begin
        filter_same = 1'b0;
      end
    end
  end

  f_filter_model :
  assert property (@(posedge clk_i) !rst_ni || filter_same);

  c_both_to_stride :
  cover property (@(posedge clk_i) rst_ni && stride_obs_o[0].valid && stride_obs_o[1].valid);

  f_lanes_taken :
  assert property (@(posedge clk_i) !rst_ni || &taken);

  f_counts :
  assert property (@(posedge clk_i) !rst_ni || counts_ok);

  f_survivors_to_stride :
  assert property (@(posedge clk_i) !rst_ni || &to_stride);
`else
  for (genvar i = 0; i < NumLanes; i++) begin : g_lane
    a_lane_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 lanes_s0_o[i].valid == $past(
        train_i[i].valid
    ) && (!lanes_s0_o[i].valid || lanes_s0_o[i].addr == $past(
        train_i[i].addr
    ) && lanes_s0_o[i].pc == $past(
        train_i[i].pc
    )));

    a_survivor_to_stride :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ##2 stride_obs_o[i].valid == $past(
        survive[i] && settings_i.engine[EngStride].enable
    ) && (!stride_obs_o[i].valid || stride_obs_o[i].addr == $past(
        train_i[i].addr, 2
    )));
  end

  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 counts_ok);
`endif

endmodule
