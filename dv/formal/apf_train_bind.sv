bind apf_train apf_train_props #(
    .Cfg(Cfg)
) u_train_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .train_i       (train_i),
    .settings_i    (settings_i),
    .lanes_s0_o    (lanes_s0_o),
    .stride_obs_o  (stride_obs_o),
    .events_o      (events_o),
    .filter_line_q (filter_line_q),
    .filter_valid_q(filter_valid_q),
    .filter_ptr_q  (filter_ptr_q)
);
