// Cover points of the stride table, bound into the stride engine's lane plan.
module apf_cov_stride (
    input logic clk_i,
    input logic rst_ni,
    input logic same_set_i,  // both lanes taken on one set
    input logic same_entry_i,  // both lanes taken on one entry
    input logic [1:0] replace_i
);

  c_lanes_one_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_set_i);

  c_lanes_one_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_entry_i);

  c_lanes_one_set_two_entries :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_set_i && !same_entry_i);

  c_entry_replaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |replace_i);

endmodule
