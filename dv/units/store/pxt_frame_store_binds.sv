// Frame store unit test binds

bind pxt_ram_sp pxt_ram_sp_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pxt_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind pxt_frame_store pxt_frame_store_chk u_pxt_frame_store_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .store_ingest_bank_free  (store_ingest_bank_free),
    .store_ingest_bank       (store_ingest_bank),
    .ingest_store_wr_valid   (ingest_store_wr_valid),
    .ingest_store_wr         (ingest_store_wr),
    .ingest_store_height     (ingest_store_height),
    .det_store_req_valid     (det_store_req_valid),
    .det_store_req_ready     (det_store_req_ready),
    .det_store_req           (det_store_req),
    .store_det_resp_valid    (store_det_resp_valid),
    .store_det_resp          (store_det_resp),
    .det_store_release       (det_store_release),
    .det_store_release_bank  (det_store_release_bank),
    .match_store_req_valid   (match_store_req_valid),
    .match_store_req_ready   (match_store_req_ready),
    .match_store_req         (match_store_req),
    .store_match_resp_valid  (store_match_resp_valid),
    .store_match_resp        (store_match_resp),
    .match_store_release     (match_store_release),
    .match_store_release_bank(match_store_release_bank),
    .store_all_bank_state    (store_all_bank_state),
    .write_valid             (write_valid),
    .write_bank              (write_bank),
    .det_read_valid_s1       (det_read_valid_s1),
    .det_read_bank_s1        (det_read_bank_s1),
    .match_read_valid_s1     (match_read_valid_s1),
    .match_read_bank_s1      (match_read_bank_s1)
);
