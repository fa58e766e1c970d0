// Observation queue from the banks to the engine's two training lanes.
module apf_l2_obs_queue
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type lane_t = l2_obs_t,
    localparam int unsigned NumBanks = Cfg.Banks,
    localparam int unsigned NumLanes = apf_pkg::NumLanes,
    localparam int unsigned DropW = $clog2(NumBanks + 1)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // BANKS
    input logic  [NumBanks-1:0] obs_valid_i,
    input lane_t [NumBanks-1:0] obs_i,

    // TRAINING PORT
    output lane_t [NumLanes-1:0] train_o,

    // COUNTER
    output logic [DropW-1:0] drop_o  // observations dropped this cycle
);

  localparam int unsigned Depth = Cfg.ObsEntries;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // QUEUE
  // The training port is always ready, so whatever the queue shows is taken at once.
  logic  [NumBanks-1:0] accepted;
  logic  [NumLanes-1:0] valid;
  lane_t [NumLanes-1:0] oldest;
  logic  [  CountW-1:0] count;

  apf_fifo #(
      .T      (lane_t),
      .Depth  (Depth),
      .NumPush(NumBanks),
      .NumPop (NumLanes)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (obs_valid_i),
      .data_i    (obs_i),
      .accepted_o(accepted),
      .valid_o   (valid),
      .data_o    (oldest),
      .pop_i     (valid),
      .count_o   (count)
  );

  // An idle lane shows zeros rather than a stale observation
  always_comb begin
    for (int k = 0; k < NumLanes; k++) begin
      train_o[k] = valid[k] ? oldest[k] : '0;
      train_o[k].valid = valid[k];
    end
  end

  // DROPS
  logic [NumBanks-1:0] dropped;

  assign dropped = obs_valid_i & ~accepted;

  always_comb begin
    drop_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      drop_o = drop_o + DropW'(dropped[b]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A drop leaves the queue full, so no observation is dropped while a slot is free
  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dropped != '0 |=> count == CountW'(Depth));

  for (genvar k = 1; k < NumLanes; k++) begin : g_lane_order
    a_lanes_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     train_o[k].valid |-> train_o[k-1].valid);
  end

  a_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count != '0 && obs_valid_i == '0 |=> count < $past(
      count
  ));

  a_drop_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(drop_o));
`endif

endmodule
