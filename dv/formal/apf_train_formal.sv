// Formal harness of the training front end at small sizes.
module apf_train_formal
  import apf_pkg::*;
  import apf_formal_pkg::*;
(
    input logic                              clk_i,
    input train_lane_t [  NumLanes-1:0]      train_i,
    input settings_t                         settings_i,
    input logic        [  NumLanes-1:0]      covered_i,
    input logic        [NumEngines-1:0][1:0] intake_pop_i
);

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  always_comb begin
    assume (settings_i.epoch_length >= EpochW'(MinEpoch) &&
            32'(settings_i.epoch_length) <= MaxEpoch);
  end

  apf_train #(
      .Cfg(FormalCfg)
  ) u_train (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .train_i       (train_i),
      .settings_i    (settings_i),
      .lanes_s0_o    (),
      .epoch_end_o   (),
      .stride_obs_o  (),
      .covered_i     (covered_i),
      .intake_valid_o(),
      .intake_o      (),
      .intake_pop_i  (intake_pop_i),
      .events_o      ()
  );

endmodule
