// Permutation search checker binds

bind pxt_perm pxt_perm_chk u_pxt_perm_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_perm_job_valid    (track_perm_job_valid),
    .track_perm_job_ready    (track_perm_job_ready),
    .track_perm_job          (track_perm_job),
    .track_perm_site_valid   (track_perm_site_valid),
    .track_perm_site_ready   (track_perm_site_ready),
    .track_perm_site         (track_perm_site),
    .perm_track_answer_valid (perm_track_answer_valid),
    .perm_track_answer_ready (perm_track_answer_ready),
    .perm_track_answer       (perm_track_answer),
    .perm_result_event_valid (perm_result_event_valid),
    .perm_result_event       (perm_result_event),
    .perm_result_report_valid(perm_result_report_valid),
    .perm_result_report_ready(perm_result_report_ready),
    .perm_result_report      (perm_result_report),
    .events_frame_valid      (u_events.events_frame_valid),
    .events_frame_num        (u_events.events_frame_num),
    .events_declare          (u_events.events_declare),
    .events_acquired         (u_events.events_acquired),
    .events_raise_new        (u_events.raise_new),
    .events_hold_valid       (u_events.hold_valid_q),
    .events_hold_count       (u_events.hold_count_q)
);
