// Detector unit test binds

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

bind pxt_ram_1r1w pxt_ram_1r1w_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pxt_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind pxt_skid pxt_skid_chk #(
    .Width(Width)
) u_pxt_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
