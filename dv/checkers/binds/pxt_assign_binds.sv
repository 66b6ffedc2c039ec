// Assignment checker binds

bind pxt_assign pxt_assign_chk u_pxt_assign_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match),
    .km_held                 (u_km.held_q),
    .km_held_real            (u_km.held_real_q),
    .km_held_row             (u_km.held_row_q),
    .km_answer_site          (u_km.answer_site),
    .km_answer_matched       (u_km.answer_matched),
    .km_answer_ion           (u_km.answer_ion)
);
