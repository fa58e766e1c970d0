// State array of one L2 bank, with a read port and a bit-masked write port.
module apf_l2_state_rf
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned StateW = Cfg.Ways * StateBitsPerWay + Cfg.Ways - 1
) (
    input logic clk_i,

    // READ
    input  logic              read_i,
    input  logic [  SetW-1:0] read_set_i,
    output logic [StateW-1:0] read_row_o,  // cycle after the read

    // WRITE
    input logic              write_i,
    input logic [  SetW-1:0] write_set_i,
    input logic [StateW-1:0] write_row_i,
    input logic [StateW-1:0] write_mask_i
);

  apf_l2_regfile #(
      .Depth(Cfg.SetsPerBank),
      .Width(StateW)
  ) u_regfile (
      .clk_i       (clk_i),
      .read_i      (read_i),
      .read_addr_i (read_set_i),
      .read_data_o (read_row_o),
      .write_i     (write_i),
      .write_addr_i(write_set_i),
      .write_data_i(write_row_i),
      .write_mask_i(write_mask_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge clk_i) write_i |-> !$isunknown({write_set_i, write_mask_i}));
`endif

endmodule
