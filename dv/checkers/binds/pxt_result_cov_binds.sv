// Result writer cover binds

bind pxt_result pxt_result_cov u_pxt_result_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .record_overflow(result_count_record_overflow),
    .bvalid         (m_axi_bvalid),
    .bready         (m_axi_bready),
    .bresp_error    (m_axi_bresp != 2'b00),
    .w_ready        (u_writer.u_w_fifo.in_ready),
    .queue_full     (32'(u_events.count_q) == 8),
    .reorder_merged (result_perm_reorder_merged),
    .series_take    (u_events.series_take),
    .series_full    (32'(u_events.series_q.beats) == 7),
    .series_dropped (u_events.series_dropped),
    .series_blocked (u_events.pend_any && 32'(u_events.count_q) + 32'(u_events.series_q.beats) <= 8),
    .motion_merged  (u_events.raise_pend[1] && u_events.raise_event[1].kind == pxt_pkg::EvMotion &&
                     u_events.pend_busy_q[4]),
    .rotation_merged(u_events.raise_pend[1] && u_events.raise_event[1].kind == pxt_pkg::EvRotation &&
                     u_events.pend_busy_q[5]),
    .rotation_with_lost(u_events.pend_busy_q[5] && u_events.pend_busy_q[2]),
    .record_longest (u_writer.in_fire && state_result_rec.last &&
                     32'(u_writer.buf_words_q[u_writer.in_buf_q]) + 1 == pxt_pkg::RecHeaderWords +
                     pxt_pkg::RecRotWords +
                     (pxt_pkg::RecEntryWords + pxt_pkg::RecMotionWords) * pxt_pkg::MaxIons)
);
