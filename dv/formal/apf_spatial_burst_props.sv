// Footprint FIFO property: every spatial candidate lies in the trigger's 2 KiB region, off the trigger line.
module apf_spatial_burst_props
  import apf_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  cand_valid_o,
    input cand_t cand_o
);

  logic in_region;

  assign in_region = !cand_o.no_limit && cand_o.source == EngSpatial &&
      cand_o.line[LineW-1:RegionOffW] == cand_o.trigger_line[LineW-1:RegionOffW] &&
      cand_o.line != cand_o.trigger_line &&
      same_region(
      cand_o.line, cand_o.trigger_line, cand_o.region_2m
  );

  // ASSERTIONS
`ifdef FORMAL
  c_cand :
  cover property (@(posedge clk_i) rst_ni && cand_valid_o);

  f_cand_in_region :
  assert property (@(posedge clk_i) !rst_ni || !cand_valid_o || in_region);
`else
  a_cand_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> in_region);
`endif

endmodule
