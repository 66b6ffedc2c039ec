// Top-level checker binds

bind pxt_top pxt_top_chk u_pxt_top_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .frame_accepted    (ingest_count_frame_accepted),
    .record_written    (result_count_record_written),
    .record_overflow   (result_count_record_overflow),
    .rec_valid         (state_result_rec_valid),
    .rec_ready         (state_result_rec_ready),
    .rec               (state_result_rec),
    .ring_busy         (u_regs.ring_busy),
    .records_owed_count(u_regs.u_counters.owed_q)
);
