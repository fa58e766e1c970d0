bind apf_issue apf_issue_props #(
    .Cfg(Cfg)
) u_issue_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cand_valid_i       (cand_valid_i),
    .cand_i             (cand_i),
    .cand_ready_o       (cand_ready_o),
    .settings_i         (settings_i),
    .cmd_i              (cmd_i),
    .issue_valid_o      (issue_valid_o),
    .issue_ready_i      (issue_ready_i),
    .issue_o            (issue_o),
    .feedback_i         (feedback_i),
    .outstanding_o      (outstanding_o),
    .inflight_valid_q   (u_inflight.valid_q),
    .inflight_accepted_q(u_inflight.accepted_q),
    .inflight_line_q    (u_inflight.line_q),
    .pending_valid_q    (u_pending.valid_q),
    .pending_line_q     (u_pending.line_q),
    .pending_older_q    (u_pending.older_q),
    .recent_valid_q     (recent_valid_q),
    .recent_line_q      (recent_line_q),
    .recent_ptr_q       (recent_ptr_q),
    .out_slot_q         (out_slot_q),
    .pick_valid_q       (pick_valid_q),
    .pick_q             (pick_q)
);

bind apf_issue apf_pending_props #(
    .Cfg(Cfg)
) u_pending_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tick_i      (tick_o),
    .flush_i     (flush),
    .age_limit_i (settings_i.age_limit),
    .insert_i    (insert),
    .write_slot  (u_pending.write_slot),
    .valid_q     (u_pending.valid_q),
    .next_age_q  (u_pending.next_age_q),
    .tick_count_q(tick_count_q)
);
