// Track table checker binds

bind pxt_track pxt_track_chk u_pxt_track_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fit_track_valid         (fit_track_valid),
    .fit_track_ready         (fit_track_ready),
    .fit_track_beat          (fit_track_beat),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match),
    .track_result_rec_valid  (track_result_rec_valid),
    .track_result_rec_ready  (track_result_rec_ready),
    .track_result_rec        (track_result_rec),
    .track_result_event_valid(track_result_event_valid),
    .track_result_event      (track_result_event),
    .track_count_ion_lost    (track_count_ion_lost)
);
