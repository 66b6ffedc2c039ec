// Rotating-mode lock rule checker bind

bind pxt_track_rotate pxt_track_rotate_chk u_pxt_track_rotate_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rot_start         (rot_start),
    .rot_acquire       (rot_acquire),
    .rot_live          (rot_live),
    .rot_event_valid   (rot_event_valid),
    .rot_event         (rot_event),
    .rot_count_coasted (rot_count_coasted),
    .rot_count_rejected(rot_count_rejected),
    .rot_count_lost    (rot_count_lost)
);
