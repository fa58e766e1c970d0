// Formal harness of the issue queue at small sizes.
module apf_issue_formal
  import apf_pkg::*;
  import apf_formal_pkg::*;
(
    input logic                       clk_i,
    input logic      [NumEngines-1:0] cand_valid_i,
    input cand_t     [NumEngines-1:0] cand_i,
    input settings_t                  settings_i,
    input cmd_t                       cmd_i,
    input logic                       issue_ready_i,
    input feedback_t                  feedback_i
);

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // SETTINGS IN RANGE
  always_comb begin
    assume (settings_i.cap >= OutstandW'(1) && settings_i.cap <= OutstandW'(MaxInflight));
    assume (settings_i.age_limit >= AgeW'(1) && settings_i.age_limit <= AgeW'(MaxAgeLimit));
    assume (settings_i.inflight_timeout >= AgeW'(1));
  end

  apf_issue #(
      .Cfg(FormalCfg)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cand_valid_i (cand_valid_i),
      .cand_i       (cand_i),
      .cand_ready_o (),
      .settings_i   (settings_i),
      .cmd_i        (cmd_i),
      .issue_valid_o(),
      .issue_ready_i(issue_ready_i),
      .issue_o      (),
      .feedback_i   (feedback_i),
      .tick_o       (),
      .outstanding_o(),
      .events_o     ()
  );

endmodule
