// Result writer checker binds

bind pxt_result pxt_result_chk u_pxt_result_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .track_result_rec_valid      (track_result_rec_valid),
    .track_result_rec_ready      (track_result_rec_ready),
    .track_result_rec            (track_result_rec),
    .track_result_event_valid    (track_result_event_valid),
    .track_result_event_kind     (track_result_event.kind),
    .regs_result_ring_slots      (regs_result_ring_slots),
    .regs_result_ring_clear      (regs_result_ring_clear),
    .result_regs_ring_head       (result_regs_ring_head),
    .m_axi_awvalid               (m_axi_awvalid),
    .m_axi_awready               (m_axi_awready),
    .m_axi_bvalid                (m_axi_bvalid),
    .m_axi_bready                (m_axi_bready),
    .m_axi_bresp                 (m_axi_bresp),
    .m_axis_res_tvalid           (m_axis_res_tvalid),
    .m_axis_res_tready           (m_axis_res_tready),
    .m_axis_res_tdata            (m_axis_res_tdata),
    .m_axis_res_tlast            (m_axis_res_tlast),
    .result_count_record_written (result_count_record_written),
    .result_count_record_overflow(result_count_record_overflow),
    .result_count_write_error    (result_count_write_error),
    .writer_events_valid         (writer_events_valid),
    .writer_events_frame         (writer_events_event.frame_num),
    .event_queue_count           (u_events.count_q)
);

bind pxt_result pxt_axi_chk u_pxt_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bresp  (m_axi_bresp)
);
