// Fitter checker binds

bind pxt_fitter pxt_fitter_chk u_pxt_fitter_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .match_fit_ready  (match_fit_ready),
    .fit_track_valid  (fit_track_valid),
    .fit_track_ready  (fit_track_ready),
    .fit_track_beat   (fit_track_beat),
    .upd_valid        (upd_valid),
    .engine_in_round  (state_q == EngRound),
    .engine_count     (count_q),
    .engine_updates   (updates_q),
    .round_start      (round_start),
    .solve_sys_valid  (sys_valid),
    .solve_queue_ready(u_solve.queue_in_ready),
    .solve_busy       ((|u_solve.at) || u_solve.queue_out_valid)
);
