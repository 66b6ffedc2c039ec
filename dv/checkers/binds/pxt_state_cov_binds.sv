// State discriminator cover binds

bind pxt_state pxt_state_cov u_pxt_state_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .sum_write          (sum_wr_en),
    .sum_clipped        (sum_wr_data.clipped),
    .sum_saturated      (sum_wr_data.saturated),
    .class_valid        (level_in_valid),
    .class_discriminated(side_c1.discriminated),
    .class_rate_zero    (level_in.rate == '0),
    .class_hold         (level_in.hold),
    .clamp_valid        (u_level.valid_q[4]),
    .clamp_hold         (u_level.hold_s5),
    .clamp_wide         (u_level.wide_s5),
    .clamp_narrow       (u_level.narrow_s5),
    .remap_write        (remap_write),
    .remap_fresh        (site_s1.fresh),
    .remap_known        (site_known_s1),
    .remap_inherit      (site_inherit_s1),
    .report_valid       (state_result_report_valid),
    .report_beats       (state_result_report.beats),
    .bank_aborted       ({store_state_bank_state[1].aborted, store_state_bank_state[0].aborted}),
    .rec_valid          (track_state_rec_valid),
    .fields_held        (u_rec.fields_held)
);
