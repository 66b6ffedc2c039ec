// Ingest checker binds

bind pxt_ingest pxt_ingest_chk u_pxt_ingest_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .s_axis_pix_tready          (s_axis_pix_tready),
    .regs_ingest_commit_pending (regs_ingest_commit_pending),
    .ingest_regs_capture        (ingest_regs_capture),
    .store_ingest_bank_free     (store_ingest_bank_free),
    .store_ingest_bank          (store_ingest_bank),
    .ingest_store_wr_valid      (ingest_store_wr_valid),
    .ingest_store_wr            (ingest_store_wr),
    .ingest_store_width         (ingest_store_width),
    .ingest_store_height        (ingest_store_height),
    .ingest_store_abort         (ingest_store_abort),
    .ingest_det_ctx_valid       (ingest_det_ctx_valid),
    .ingest_det_ctx             (ingest_det_ctx),
    .ingest_count_frame_seen    (ingest_count_frame_seen),
    .ingest_count_frame_accepted(ingest_count_frame_accepted),
    .ingest_count_abort_cause   (ingest_count_abort_cause),
    .ingest_count_flagged_pixel (ingest_count_flagged_pixel),
    .ingest_result_err_valid    (ingest_result_err_valid),
    .ingest_result_err_code     (ingest_result_err_code),
    .cal_ingest_valid           (cal_ingest_valid),
    .ingest_cal_take            (ingest_cal_take),
    .ingest_store_cal_error     (ingest_store_cal_error),
    .ingest_regs_frame_start    (ingest_regs_frame_start),
    .cal_pend_q                 (cal_pend_q),
    .err_valid                  (err_valid),
    .cal_err_now                (cal_err_now)
);

bind pxt_ingest pxt_axis_chk #(
    .Width($bits(s_axis_pix_tdata) + 2)
) u_pix_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axis_pix_tvalid),
    .ready(s_axis_pix_tready),
    .data ({s_axis_pix_tuser, s_axis_pix_tlast, s_axis_pix_tdata})
);

bind pxt_ingest pxt_axis_chk #(
    .Width($bits(ingest_det_ctx))
) u_ctx_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ingest_det_ctx_valid),
    .ready(ingest_det_ctx_ready),
    .data (ingest_det_ctx)
);
