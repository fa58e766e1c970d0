// Cover points of the block as a whole, bound into apf_top.
module apf_cov_top
  import apf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TRAINING
    input logic [NumLanes-1:0] train_valid_i,
    input logic lane1_valid_i,
    input logic [NumLanes-1:0] epoch_end_i,
    input settings_t settings_i,

    // ISSUE AND FEEDBACK
    input logic issue_fire_i,
    input logic [LineW-1:0] issue_line_i,
    input engine_e issue_source_i,
    input feedback_t feedback_i,
    input logic [OutstandW-1:0] outstanding_i,

    // EVENTS
    input logic [NumEngines-1:0] queue_full_i,
    input logic [NumEngines-1:0] queue_replace_i,
    input logic [NumEngines-1:0] burst_age_out_i,
    input logic spatial_sweep_i,
    input logic corr_sweep_i,
    input logic pattern_drop_i,
    input logic [NumEngines-1:0] replace_i  // an engine replaced a live table entry
);

  // DISTANCE AND DEGREE WRITES
  typedef logic [NumLevels:0][DistW+DegW-1:0] reach_rows_t;

  function automatic reach_rows_t reach_rows(input engine_cfg_t cfg);
    reach_rows_t rows;
    rows[NumLevels] = {cfg.static_row.distance, cfg.static_row.degree};
    for (int l = 0; l < NumLevels; l++) rows[l] = {cfg.rows[l].distance, cfg.rows[l].degree};
    return rows;
  endfunction

  reach_rows_t [NumEngines-1:0] rows_q;
  logic [NumEngines-1:0] row_write;

  always_ff @(posedge clk_i) begin : p_rows
    for (int e = 0; e < NumEngines; e++) rows_q[e] <= reach_rows(settings_i.engine[e]);
  end

  always_comb begin : p_row_write
    for (int e = 0; e < NumEngines; e++) begin
      row_write[e] = (reach_rows(settings_i.engine[e]) != rows_q[e]) && (outstanding_i != '0);
    end
  end

  // FEEDBACK AFTER A TABLE REPLACEMENT
  // Every issued line keeps the replacement count of its engine at issue. A feedback event for
  // the line after that count has moved on may name a line whose table entry is gone.
  int unsigned replaced_q[NumEngines];
  int unsigned stamp_q[logic [LineW+1:0]];
  logic [NumEngines-1:0] stale_source_q;
  logic [3:0] stale_kind_q;

  // The tables of this monitor are simulation-only, so they are updated with blocking writes.
  always @(posedge clk_i) begin : p_stale
    logic [LineW+1:0] key;
    stale_source_q <= '0;
    stale_kind_q   <= '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (replace_i[e]) replaced_q[e] = replaced_q[e] + 1;
    end
    if (feedback_i.valid) begin
      key = {feedback_i.source, feedback_i.line};
      if (stamp_q.exists(key) && (stamp_q[key] != replaced_q[feedback_i.source])) begin
        stale_source_q[feedback_i.source] <= 1'b1;
        stale_kind_q[feedback_i.kind] <= 1'b1;
      end
    end
    if (issue_fire_i) stamp_q[{issue_source_i, issue_line_i}] = replaced_q[issue_source_i];
  end

  // COVER POINTS
  c_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |queue_full_i);

  c_pending_replace :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |queue_replace_i);

  c_burst_age_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |burst_age_out_i);

  c_spatial_sweep_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spatial_sweep_i && |train_valid_i);

  c_corr_sweep_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) corr_sweep_i && |train_valid_i);

  c_pattern_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pattern_drop_i);

  c_epoch_end_lane0_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_end_i[0] && lane1_valid_i);

  c_epoch_end_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_end_i[1]);

  c_epoch_end_longest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  |epoch_end_i && (settings_i.epoch_length == EpochW'(MaxEpoch)));

  c_region_to_2m :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(settings_i.region_2m));

  c_region_to_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(settings_i.region_2m));

  c_row_write_stride_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_write[EngStride]);

  c_row_write_stream_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_write[EngStream]);

  c_stale_stride :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_source_q[EngStride]);

  c_stale_stream :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_source_q[EngStream]);

  c_stale_spatial :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_source_q[EngSpatial]);

  c_stale_corr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_source_q[EngCorr]);

  c_stale_fill_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_kind_q[FbFillDone]);

  c_stale_late_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_kind_q[FbLateMerge]);

  c_stale_first_use :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_kind_q[FbFirstUse]);

  c_stale_evict_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_kind_q[FbEvictUnused]);

endmodule
