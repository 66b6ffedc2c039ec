// Calibration fetch checker binds

bind pxt_cal_fetch pxt_cal_fetch_chk u_pxt_cal_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rlast     (m_axi_rlast),
    .cal_ingest_valid(cal_ingest_valid),
    .ingest_cal_take (ingest_cal_take),
    .desc_count      (desc_count_q),
    .list_count      (u_list.count_q),
    .list_inflight   (u_list.inflight_q),
    .half_full       (half_full),
    .half_release    (half_release),
    .half_release_idx(half_release_idx),
    .r_valid         (r_valid_q),
    .beat_map        (beat_map),
    .beat_list       (beat_list)
);
