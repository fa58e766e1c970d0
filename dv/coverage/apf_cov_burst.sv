// Cover points of the burst FIFO, bound into apf_burst.
module apf_cov_burst
  import apf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cut_i,  // the rest of the head burst lies outside its trigger's region
    input logic descending_i,
    input logic region_2m_i,
    input engine_e source_i
);

  logic stride_down;
  assign stride_down = cut_i && descending_i && (source_i == EngStride);

  c_desc_stride_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stride_down && !region_2m_i);

  c_desc_stride_2m :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stride_down && region_2m_i);

endmodule
