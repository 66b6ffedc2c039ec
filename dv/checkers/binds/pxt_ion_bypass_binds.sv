// Candidate bypass checker binds

bind pxt_ion_bypass pxt_axis_chk #(
    .Width($bits(det_match_beat))
) u_cand_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(det_match_valid),
    .ready(det_match_ready),
    .data (det_match_beat)
);

bind pxt_ion_bypass pxt_axis_chk #(
    .Width($bits(fit_track_beat))
) u_ion_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fit_track_valid),
    .ready(fit_track_ready),
    .data (fit_track_beat)
);
