// Replacement of a live table entry, bound into the stream, spatial and correlation engines.
module apf_cov_table (
    input logic clk_i,
    input logic rst_ni,
    input logic replace_i
);

  c_entry_replaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replace_i);

endmodule
