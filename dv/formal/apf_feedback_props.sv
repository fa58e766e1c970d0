// Level properties and the carry of engine counts across epoch ends.
module apf_feedback_props
  import apf_pkg::*;
(
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic          [  NumLanes-1:0]                             epoch_end_i,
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
    a_counts_carry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) carry_q[e] |-> kept[e]);

    a_counts_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) restart_q[e] |-> cleared[e]);

    a_counts_restart_on_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_restart_q[e] |-> fresh[e]);
  end
`endif

endmodule
