// Level properties and the carry and restart of engine counts.
module apf_feedback_props
  import apf_pkg::*;
(
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic          [  NumLanes-1:0]                             epoch_end_i,
    input logic                                                       issue_fire_i,
    input engine_e                                                    issue_source_i,
    input fill_e                                                      issue_fill_i,
    input feedback_t                                                  feedback_i,
    input settings_t                                                  settings_i,
    input logic          [           1:0][NumEngines-1:0][LevelW-1:0] level_o,
    input logic          [NumEngines-1:0][    LevelW-1:0]             level_status_o,
    input logic                                                       count_end_i,
    input logic          [NumEngines-1:0]                             reached_i,
    input logic          [NumEngines-1:0]                             write_restart_i,
    input epoch_engine_t [NumEngines-1:0]                             counts_i
);

  localparam logic [LevelW-1:0] TopLevel = LevelW'(NumLevels - 1);

  // EPOCH BETWEEN MOVES
  // An engine may move again only after another epoch has ended.
  logic [NumEngines-1:0][LevelW-1:0] level_q;
  logic [NumEngines-1:0] moved;
  logic [NumEngines-1:0] armed_q;
  logic [NumEngines-1:0] in_range;
  logic [NumEngines-1:0] one_step;
  logic [1:0][NumEngines-1:0] slot_in_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= {NumEngines{LevelW'(ResetLevel)}};
      armed_q <= '0;
    end else begin
      level_q <= level_status_o;
      for (int e = 0; e < NumEngines; e++) begin
        if (|epoch_end_i) begin
          armed_q[e] <= 1'b1;
        end else if (moved[e]) begin
          armed_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      moved[e] = level_status_o[e] != level_q[e];
      in_range[e] = level_status_o[e] <= TopLevel;
      one_step[e] = level_status_o[e] <= level_q[e] + LevelW'(1) &&
          level_q[e] <= level_status_o[e] + LevelW'(1);
      for (int s = 0; s < 2; s++) begin
        slot_in_range[s][e] = level_o[s][e] <= TopLevel;
      end
    end
  end

  // CARRIED COUNTS
  // The controller asserts count_end_i in the cycle after the epoch end, and reached_i
  // marks an engine sampled at that end. write_restart_i marks the count cycle of a CTRL
  // write that turned the engine on or changed its mode.
  epoch_engine_t [NumEngines-1:0] counts_q;
  logic [NumEngines-1:0] carry_q;
  logic [NumEngines-1:0] restart_q;
  logic [NumEngines-1:0] write_restart_q;
  logic [NumEngines-1:0] kept;
  logic [NumEngines-1:0] cleared;
  logic [NumEngines-1:0] fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q <= '0;
      carry_q <= '0;
      restart_q <= '0;
      write_restart_q <= '0;
    end else begin
      counts_q <= counts_i;
      carry_q <= count_end_i ? ~reached_i & ~write_restart_i : '0;
      restart_q <= count_end_i ? reached_i : '0;
      write_restart_q <= write_restart_i;
    end
  end

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      kept[e] = counts_i[e].issued >= counts_q[e].issued &&
          counts_i[e].useful >= counts_q[e].useful &&
          counts_i[e].late >= counts_q[e].late &&
          counts_i[e].useless >= counts_q[e].useless;
      cleared[e] = counts_i[e] == '0;
      fresh[e] = counts_i[e].issued <= EpochCountW'(1) && counts_i[e].useful <= EpochCountW'(1) &&
          counts_i[e].late <= EpochCountW'(1) && counts_i[e].useless <= EpochCountW'(1);
    end
  end

  // COUNTS FROM THE PORTS
  // I and U rebuilt from the port events, the CTRL settings and the epoch ends, one cycle
  // ahead of the controller's own counts. The settings show a write one cycle after its
  // access phase, when the registered events of that phase's cycle are also in hand.
  typedef logic [EpochCountW-1:0] count_t;

  function automatic count_t add_one(input count_t count, input logic step);
    return (step && count != '1) ? count + count_t'(1) : count;
  endfunction

  logic issue_l2_q;
  engine_e issue_source_q;
  logic feedback_valid_q;
  fb_kind_e feedback_kind_q;
  engine_e feedback_source_q;
  logic [NumEngines-1:0] enable_q;
  logic [NumEngines-1:0] adaptive_mode_q;
  count_t [NumEngines-1:0] model_issued_q;
  count_t [NumEngines-1:0] model_useful_q;
  count_t [NumEngines-1:0] model_issued_late_q;
  count_t [NumEngines-1:0] model_useful_late_q;
  logic [NumEngines-1:0] write_restart;
  count_t [NumEngines-1:0] model_issued;
  count_t [NumEngines-1:0] model_useful;
  logic [NumEngines-1:0] matched;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      write_restart[e] = (settings_i.engine[e].enable && !enable_q[e]) ||
          settings_i.engine[e].adaptive != adaptive_mode_q[e];
      model_issued[e] = add_one(write_restart[e] ? '0 : model_issued_q[e],
                                issue_l2_q && issue_source_q == engine_e'(e));
      model_useful[e] = add_one(
        write_restart[e] ? '0 : model_useful_q[e],
        feedback_valid_q && feedback_source_q == engine_e'(e) &&
                                (feedback_kind_q == FbFirstUse || feedback_kind_q == FbLateMerge)
      );
      matched[e] = counts_i[e].issued == model_issued_late_q[e] &&
          counts_i[e].useful == model_useful_late_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_l2_q <= 1'b0;
      issue_source_q <= EngStride;
      feedback_valid_q <= 1'b0;
      feedback_kind_q <= fb_kind_e'(0);
      feedback_source_q <= EngStride;
      enable_q <= EnginesOnAtReset;
      adaptive_mode_q <= '1;
      model_issued_q <= '0;
      model_useful_q <= '0;
      model_issued_late_q <= '0;
      model_useful_late_q <= '0;
    end else begin
      issue_l2_q <= issue_fire_i && issue_fill_i == FillL2;
      issue_source_q <= issue_source_i;
      feedback_valid_q <= feedback_i.valid;
      feedback_kind_q <= feedback_i.kind;
      feedback_source_q <= feedback_i.source;
      for (int e = 0; e < NumEngines; e++) begin
        enable_q[e] <= settings_i.engine[e].enable;
        adaptive_mode_q[e] <= settings_i.engine[e].adaptive;
        if (|epoch_end_i && model_issued[e] >= EpochCountW'(settings_i.min_samples)) begin
          model_issued_q[e] <= '0;
          model_useful_q[e] <= '0;
        end else begin
          model_issued_q[e] <= model_issued[e];
          model_useful_q[e] <= model_useful[e];
        end
      end
      model_issued_late_q <= model_issued_q;
      model_useful_late_q <= model_useful_q;
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  c_counts_carried :
  cover property (@(posedge clk_i) rst_ni && (carry_q & kept) != '0 && counts_q != '0);

  f_counts_carry :
  assert property (@(posedge clk_i) !rst_ni || (carry_q & ~kept) == '0);

  f_counts_restart :
  assert property (@(posedge clk_i) !rst_ni || (restart_q & ~cleared) == '0);

  c_counts_restart_on_write :
  cover property (@(posedge clk_i) rst_ni && (write_restart_q & ~restart_q) != '0 &&
                  counts_q != '0);

  f_counts_restart_on_write :
  assert property (@(posedge clk_i) !rst_ni || (write_restart_q & ~fresh) == '0);

  f_counts_follow_ports :
  assert property (@(posedge clk_i) !rst_ni || &matched);

  c_level_moved :
  cover property (@(posedge clk_i) rst_ni && moved != '0);

  f_level_range :
  assert property (@(posedge clk_i) !rst_ni || (&in_range && &slot_in_range));

  f_level_one_step :
  assert property (@(posedge clk_i) !rst_ni || &one_step);

  f_one_move_per_epoch :
  assert property (@(posedge clk_i) !rst_ni || (moved & ~armed_q) == '0);
`else
  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &in_range && &slot_in_range);

  a_level_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 &one_step);

  for (genvar e = 0; e < NumEngines; e++) begin : g_move
    a_one_move_per_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) moved[e] |-> armed_q[e]);
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_counts
    a_counts_follow_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni) matched[e]);

    a_counts_carry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) carry_q[e] |-> kept[e]);

    a_counts_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) restart_q[e] |-> cleared[e]);

    a_counts_restart_on_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_restart_q[e] |-> fresh[e]);
  end
`endif

endmodule
