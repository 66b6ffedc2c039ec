// Track table cover binds

bind pxt_track pxt_track_cov u_pxt_track_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .ion_overflow    (track_count_ion_overflow),
    .record_ready    (u_record.u_fifo.in_ready),
    .search_ready    (u_search.u_fifo.in_ready),
    .state_job_valid (track_state_job_valid),
    .state_job_ready (track_state_job_ready),
    .state_site_valid(track_state_site_valid),
    .state_site_ready(track_state_site_ready),
    .motion_event_valid (motion_event_valid),
    .motion_event_rising(motion_event.payload[IonIdxW]),
    .alarm_lost         (u_update.tag_q[5].valid && u_update.lost_s5 &&
                         u_update.state_s5.motion.alarm),
    .estimate_offered   (u_motion.valid_q[0] && u_motion.present_s1 && u_motion.on_s1 &&
                         u_motion.est_s1.flags.estimated),
    .estimate_flags     (u_motion.est_s1.flags)
);
