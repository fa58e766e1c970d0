// Tag array of one L2 bank, one row of every way's tag and source a set.
module apf_l2_tag_ram
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned BankW = $clog2(Cfg.Banks),
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned TagW = apf_pkg::LineW - BankW - SetW,
    localparam int unsigned WayW = TagW + SourceW
) (
    input  logic                          clk_i,
    input  logic                          req_i,
    input  logic                          write_i,  // whole row
    input  logic [    SetW-1:0]           set_i,
    input  logic [Cfg.Ways-1:0][WayW-1:0] row_i,
    output logic [Cfg.Ways-1:0][WayW-1:0] row_o     // cycle after the read
);

  apf_l2_ram_1p #(
      .Depth(Cfg.SetsPerBank),
      .Width(Cfg.Ways * WayW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (write_i),
      .addr_i (set_i),
      .wdata_i(row_i),
      .rdata_o(row_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A write is made only with the request, so a write strobe alone would be lost
  a_write_requested :
  assert property (@(posedge clk_i) write_i |-> req_i);
`endif

endmodule
