// Data array of one L2 bank, one line a row, addressed by set and way.
module apf_l2_data_ram
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned WayIndexW = $clog2(Cfg.Ways)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [     SetW-1:0] set_i,
    input  logic [WayIndexW-1:0] way_i,
    input  logic [    DataW-1:0] line_i,
    output logic [    DataW-1:0] line_o    // cycle after the read
);

  apf_l2_ram_1p #(
      .Depth(Cfg.SetsPerBank * Cfg.Ways),
      .Width(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (write_i),
      .addr_i ({set_i, way_i}),
      .wdata_i(line_i),
      .rdata_o(line_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A write is made only with the request, so a write strobe alone would be lost
  a_write_requested :
  assert property (@(posedge clk_i) write_i |-> req_i);

  a_way_range :
  assert property (@(posedge clk_i)
                   req_i |-> way_i < WayIndexW'(Cfg.Ways - 1) || way_i == WayIndexW'(Cfg.Ways - 1));
`endif

endmodule
