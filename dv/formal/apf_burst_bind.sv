bind apf_burst apf_burst_props u_burst_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cand_valid_o(cand_valid_o),
    .cand_o      (cand_o)
);

bind apf_spatial_burst apf_spatial_burst_props u_spatial_burst_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cand_valid_o(cand_valid_o),
    .cand_o      (cand_o)
);
