// Detector checker binds

bind pxt_detector pxt_detector_chk u_pxt_detector_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ingest_det_ctx_valid  (ingest_det_ctx_valid),
    .ingest_det_ctx_ready  (ingest_det_ctx_ready),
    .ingest_det_ctx_bank   (ingest_det_ctx.bank),
    .det_store_req_valid   (det_store_req_valid),
    .det_store_req_ready   (det_store_req_ready),
    .det_store_req         (det_store_req),
    .store_det_resp_valid  (store_det_resp_valid),
    .det_store_release     (det_store_release),
    .det_store_release_bank(det_store_release_bank),
    .det_match_valid       (det_match_valid),
    .det_match_ready       (det_match_ready),
    .det_match_beat        (det_match_beat),
    .seq_ctrl_used         (seq_ctrl_used)
);
