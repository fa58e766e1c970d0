// Aylmer-PF composite L2 data prefetch engine.
module apf_top
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type TrainT = train_lane_t,
    parameter type IssueT = issue_req_t,
    parameter type FeedbackT = feedback_t
) (
    input logic clk_i,
    input logic rst_ni,

    // TRAINING
    input TrainT [NumLanes-1:0] train_i,

    // ISSUE
    output logic  issue_valid_o,
    input  logic  issue_ready_i,
    output IssueT issue_o,

    // FEEDBACK
    input FeedbackT feedback_i,
    input logic [MeshW-1:0] mesh_load_i,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o
);

  // SETTINGS AND STATUS
  settings_t settings;
  cmd_t cmd;
  logic [OutstandW-1:0] outstanding;
  logic [NumEngines-1:0][LevelW-1:0] level_status;
  epoch_stats_t epoch_stats;
  logic [1:0][NumEngines-1:0][LevelW-1:0] level;
  logic tick;

  // EVENTS
  train_events_t train_events;
  burst_events_t [NumEngines-1:0] burst_events;
  issue_events_t issue_events;
  fb_events_t fb_events;
  table_events_t [NumEngines-1:0] table_events;
  logic spatial_sweep_busy;
  logic corr_sweep_busy;

  // TRAINING FRONT END
  obs_t [NumLanes-1:0] lanes_s0;
  obs_t [NumLanes-1:0] stride_obs;
  logic [NumLanes-1:0] epoch_end;
  /* verilator lint_off UNUSEDSIGNAL */  // the stride engine takes the lanes, not an intake FIFO
  obs_t [NumEngines-1:0][1:0] intake;
  logic [NumEngines-1:0][1:0] intake_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumEngines-1:0][1:0] intake_pop;
  logic [NumLanes-1:0] covered;
  logic stream_ready;

  apf_train #(
      .Cfg   (Cfg),
      .TrainT(TrainT)
  ) u_train (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .train_i       (train_i),
      .settings_i    (settings),
      .lanes_s0_o    (lanes_s0),
      .epoch_end_o   (epoch_end),
      .stride_obs_o  (stride_obs),
      .covered_i     (covered),
      .intake_valid_o(intake_valid),
      .intake_o      (intake),
      .intake_pop_i  (intake_pop),
      .events_o      (train_events)
  );

  assign intake_pop[EngStride] = '0;
  assign intake_pop[EngStream] = {1'b0, stream_ready && intake_valid[EngStream][0]};

  // STRIDE ENGINE
  logic  [NumEngines-1:0] cand_valid;
  cand_t [NumEngines-1:0] cand;
  logic  [NumEngines-1:0] cand_ready;

  apf_stride #(
      .Cfg(Cfg)
  ) u_stride (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lanes_s0_i  (lanes_s0),
      .obs_s1_i    (stride_obs),
      .settings_i  (settings),
      .cmd_i       (cmd),
      .level_i     (level),
      .tick_i      (tick),
      .cand_valid_o(cand_valid[EngStride]),
      .cand_o      (cand[EngStride]),
      .cand_ready_i(cand_ready[EngStride]),
      .events_o    (burst_events[EngStride]),
      .covered_o   (covered)
  );

  // STREAM ENGINE
  apf_stream #(
      .Cfg(Cfg)
  ) u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .intake_valid_i(intake_valid[EngStream][0]),
      .intake_i      (intake[EngStream][0]),
      .intake_ready_o(stream_ready),
      .settings_i    (settings),
      .cmd_i         (cmd),
      .level_i       (level),
      .tick_i        (tick),
      .cand_valid_o  (cand_valid[EngStream]),
      .cand_o        (cand[EngStream]),
      .cand_ready_i  (cand_ready[EngStream]),
      .events_o      (burst_events[EngStream])
  );

  // The stride and stream engines keep no tables that sweep.
  assign table_events[EngStride] = '0;
  assign table_events[EngStream] = '0;

  // SPATIAL ENGINE
  apf_spatial #(
      .Cfg(Cfg)
  ) u_spatial (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .intake_valid_i(intake_valid[EngSpatial]),
      .intake_i      (intake[EngSpatial]),
      .intake_pop_o  (intake_pop[EngSpatial]),
      .settings_i    (settings),
      .cmd_i         (cmd),
      .level_i       (level),
      .tick_i        (tick),
      .cand_valid_o  (cand_valid[EngSpatial]),
      .cand_o        (cand[EngSpatial]),
      .cand_ready_i  (cand_ready[EngSpatial]),
      .events_o      (burst_events[EngSpatial]),
      .table_events_o(table_events[EngSpatial]),
      .sweep_busy_o  (spatial_sweep_busy)
  );

  // CORRELATION ENGINE
  logic corr_ready;

  apf_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .intake_valid_i(intake_valid[EngCorr][0]),
      .intake_i      (intake[EngCorr][0]),
      .intake_ready_o(corr_ready),
      .settings_i    (settings),
      .cmd_i         (cmd),
      .level_i       (level),
      .tick_i        (tick),
      .cand_valid_o  (cand_valid[EngCorr]),
      .cand_o        (cand[EngCorr]),
      .cand_ready_i  (cand_ready[EngCorr]),
      .events_o      (burst_events[EngCorr]),
      .table_events_o(table_events[EngCorr]),
      .sweep_busy_o  (corr_sweep_busy)
  );

  assign intake_pop[EngCorr] = {1'b0, corr_ready};

  // ISSUE QUEUE
  apf_issue #(
      .Cfg      (Cfg),
      .IssueT   (IssueT),
      .FeedbackT(FeedbackT)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_valid_i (cand_valid),
      .cand_i       (cand),
      .cand_ready_o (cand_ready),
      .settings_i   (settings),
      .cmd_i        (cmd),
      .issue_valid_o(issue_valid_o),
      .issue_ready_i(issue_ready_i),
      .issue_o      (issue_o),
      .feedback_i   (feedback_i),
      .tick_o       (tick),
      .outstanding_o(outstanding),
      .events_o     (issue_events)
  );

  // FEEDBACK CONTROLLER
  apf_feedback #(
      .Cfg      (Cfg),
      .FeedbackT(FeedbackT)
  ) u_feedback (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lanes_s0_i    (lanes_s0),
      .epoch_end_i   (epoch_end),
      .issue_fire_i  (issue_valid_o && issue_ready_i),
      .issue_source_i(issue_o.source),
      .issue_fill_i  (issue_o.fill),
      .feedback_i    (feedback_i),
      .mesh_load_i   (mesh_load_i),
      .settings_i    (settings),
      .level_o       (level),
      .level_status_o(level_status),
      .epoch_stats_o (epoch_stats),
      .events_o      (fb_events)
  );

  // REGISTERS
  apf_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .settings_o    (settings),
      .cmd_o         (cmd),
      .outstanding_i (outstanding),
      .level_status_i(level_status),
      .sweep_busy_i  (spatial_sweep_busy || corr_sweep_busy),
      .train_events_i(train_events),
      .burst_events_i(burst_events),
      .issue_events_i(issue_events),
      .fb_events_i   (fb_events),
      .table_events_i(table_events),
      .epoch_stats_i (epoch_stats)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_o
  ));

  a_issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(issue_valid_o));

  a_apb_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> !$isunknown(
      {pready_o, pslverr_o}
  ));
`endif

endmodule
