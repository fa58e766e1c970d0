bind apf_top apf_cov_top u_cov_top (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .train_valid_i({train_i[1].valid, train_i[0].valid}),
    .lane1_valid_i(lanes_s0[1].valid),
    .epoch_end_i(epoch_end),
    .settings_i(settings),
    .issue_fire_i(issue_valid_o && issue_ready_i),
    .issue_line_i(issue_o.line),
    .issue_source_i(issue_o.source),
    .feedback_i(feedback_i),
    .outstanding_i(outstanding),
    .queue_full_i(issue_events.queue_full_drop),
    .queue_replace_i(issue_events.queue_replace),
    .burst_age_out_i({
      burst_events[3].burst_age_out,
      burst_events[2].burst_age_out,
      burst_events[1].burst_age_out,
      burst_events[0].burst_age_out
    }),
    .spatial_sweep_i(spatial_sweep_busy),
    .corr_sweep_i(corr_sweep_busy),
    .pattern_drop_i(table_events[EngSpatial].pattern_drop),
    .replace_i({
      u_corr.u_cov_table.replace_i,
      u_spatial.u_cov_table.replace_i,
      u_stream.u_cov_table.replace_i,
      |u_stride.u_plan.u_cov_stride.replace_i
    })
);

bind apf_stride_plan apf_cov_stride u_cov_stride (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .same_set_i(taken_i[0] && taken_i[1] && pair_q.same_set),
    .same_entry_i(taken_i[0] && taken_i[1] && pair_q.same_hash),
    .replace_i({
      taken_i[1] && (planned[1].outcome == OutAlloc) && (&read_i[1].valid),
      taken_i[0] && !(|tag_hit[0]) && (&read_i[0].valid)
    })
);

bind apf_burst apf_cov_burst u_cov_burst (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cut_i(fire && (head.burst.count > DegW'(1)) && !next_inside[head_q]),
    .descending_i(head.burst.step[StrideW-1]),
    .region_2m_i(head.burst.region_2m),
    .source_i(head.burst.source)
);

bind apf_stream apf_cov_table u_cov_table (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .replace_i(taken_s2 && !hit && (&valid_q))
);

bind apf_spatial apf_cov_table u_cov_table (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .replace_i(evict)
);

bind apf_corr apf_cov_table u_cov_table (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .replace_i(table_req && ram_we_q && far_slot_q && !far_hit && read_data_q.way[0].valid
               && read_data_q.way[1].valid)
);

bind apf_stride apf_cov_exit u_cov_exit ();
bind apf_stream apf_cov_exit u_cov_exit ();
bind apf_spatial apf_cov_exit u_cov_exit ();
bind apf_corr apf_cov_exit u_cov_exit ();
bind apf_issue apf_cov_exit u_cov_exit ();
