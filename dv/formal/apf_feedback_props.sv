// Level properties: every level stays in range and moves at most one step per epoch.
module apf_feedback_props
  import apf_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic [  NumLanes-1:0]                             epoch_end_i,
    input logic [           1:0][NumEngines-1:0][LevelW-1:0] level_o,
    input logic [NumEngines-1:0][    LevelW-1:0]             level_status_o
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

  // ASSERTIONS
`ifdef FORMAL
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
`endif

endmodule
