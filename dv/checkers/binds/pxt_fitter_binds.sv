// Fitter checker binds

bind pxt_fitter pxt_fitter_chk u_pxt_fitter_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .match_fit_ready(match_fit_ready),
    .fit_track_valid(fit_track_valid),
    .fit_track_ready(fit_track_ready),
    .fit_track_beat (fit_track_beat),
    .upd_valid      (upd_valid),
    .engine_in_round(state_q == EngRound),
    .engine_count   (count_q),
    .engine_updates (updates_q),
    .half_filling   ({half_state_q[1] == HalfFilling, half_state_q[0] == HalfFilling}),
    .half_full      ({half_state_q[1] == HalfFull, half_state_q[0] == HalfFull}),
    .fill_half      (fill_half_q),
    .fit_half       (fit_half_q),
    .win_en         (win_en),
    .win_we         (win_we),
    .release_half   (release_half),
    .engine_idle    (state_q == EngIdle),
    .engine_output  (state_q == EngOutput),
    .round          (round_q),
    .rounds         (rounds_q),
    .round_rd_en    (round_rd_en),
    .round_rd_addr  (round_rd_addr)
);
