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
    .estimate_flags     (u_motion.est_s1.flags),
    .rot_start          (rot_start),
    .rot_acquire        (u_rotate.acquire_q),
    .rot_step_changed   (frame_q.rot_step != prev_step_q),
    .rot_predict_done   (rot_predict_done),
    .rot_k              (u_rotate.k_q),
    .rot_coasted        (track_count_rot_coasted),
    .rot_rejected       (track_count_rot_rejected),
    .rot_lost           (track_count_rot_lost),
    .rot_accepted       (u_rotate.status_q.accepted),
    .rot_locked         (rot_event_valid && rot_event.payload[pxt_pkg::EvRotLocked]),
    .rot_count_low      (u_rotate.sums.n < u_rotate.live_q.min_tracks),
    .rot_half_low       ({u_rotate.sums.n, 1'b0} < {1'b0, u_rotate.sites_q}),
    .rot_delta_over     (u_rotate.delta_over_q),
    .rot_residual_ok    (u_rotate.residual_ok_q),
    .rot_angle          (track_regs_rot_angle),
    .rot_hold           (hold_q),
    .record_start       (record_start_q),
    .rot_sites_full     (!clear && held_q == IonCntW'(MaxIons))
);
