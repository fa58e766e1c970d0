// Cover points of the burst FIFO, bound into apf_burst.
module apf_cov_burst
  import apf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cut_i,  // a candidate is taken and the next one lies outside the region
    input logic descending_i,
    input logic region_2m_i,
    input engine_e source_i
);

  logic cut_down;
  assign cut_down = cut_i && descending_i;

  c_desc_stride_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  cut_down && !region_2m_i && (source_i == EngStride));

  c_desc_stride_2m :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  cut_down && region_2m_i && (source_i == EngStride));

  c_desc_stream_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  cut_down && !region_2m_i && (source_i == EngStream));

  c_desc_stream_2m :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  cut_down && region_2m_i && (source_i == EngStream));

endmodule
