bind apf_feedback apf_feedback_props u_feedback_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .epoch_end_i   (epoch_end_i),
    .level_o       (level_o),
    .level_status_o(level_status_o)
);
