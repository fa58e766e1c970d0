// Formal harness of the feedback controller at small sizes.
module apf_feedback_formal
  import apf_pkg::*;
(
    input logic                     clk_i,
    input obs_t      [NumLanes-1:0] lanes_s0_i,
    input logic      [NumLanes-1:0] epoch_end_i,
    input logic                     issue_fire_i,
    input engine_e                  issue_source_i,
    input fill_e                    issue_fill_i,
    input feedback_t                feedback_i,
    input logic      [   MeshW-1:0] mesh_load_i,
    input settings_t                settings_i
);

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // FRONT-END RULES
  // An epoch holds at least 1,024 accesses and the port takes two a cycle, so
  // epoch ends are 512 cycles apart or more. The proof allows them much closer.
  logic [apf_formal_pkg::EpochGapW-1:0] gap_q;

  always_ff @(posedge clk_i) begin
    if (init_q || |epoch_end_i) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_comb begin
    assume (epoch_end_i != 2'b11);
    for (int l = 0; l < NumLanes; l++) begin
      if (epoch_end_i[l]) assume (lanes_s0_i[l].valid);
    end
    if (!init_q && |epoch_end_i) assume (gap_q == '1);
    for (int m = 0; m < NumMesh; m++) begin
      assume (settings_i.mesh_ceiling[m] <= LevelW'(NumLevels - 1));
    end
    assume (settings_i.accuracy_low <= settings_i.accuracy_high);
    assume (settings_i.min_samples >= MinSamplesW'(1));
  end

  apf_feedback #(
      .Cfg(apf_formal_pkg::FormalCfg)
  ) u_feedback (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lanes_s0_i    (lanes_s0_i),
      .epoch_end_i   (epoch_end_i),
      .issue_fire_i  (issue_fire_i),
      .issue_source_i(issue_source_i),
      .issue_fill_i  (issue_fill_i),
      .feedback_i    (feedback_i),
      .mesh_load_i   (mesh_load_i),
      .settings_i    (settings_i),
      .level_o       (),
      .level_status_o(),
      .epoch_stats_o (),
      .events_o      ()
  );

endmodule
