// Bind statements of every bound checker, one section per unit.
// Compiled only by simulation file lists (dv/pxt_sim.f). Each unit owner
// adds binds for its own modules in its section; a checker module lives in
// dv/checkers/<module>_chk.sv and is listed in dv/pxt_sim.f.

// ---------------------------------------------------------------- common
bind pxt_fifo pxt_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_pxt_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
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

bind pxt_ram_sp pxt_ram_sp_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pxt_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

// ---------------------------------------------------------------- ingest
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
    .ingest_result_err_code     (ingest_result_err_code)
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

// ---------------------------------------------------------------- store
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

// ---------------------------------------------------------------- detect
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

// ---------------------------------------------------------------- ion bypass
bind pxt_ion_bypass pxt_axis_chk #(
    .Width($bits(det_match_beat))
) u_cand_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(det_match_valid),
    .ready(det_match_ready),
    .data (det_match_beat)
);

bind pxt_ion_bypass pxt_axis_chk #(
    .Width($bits(fit_track_beat))
) u_ion_axis_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fit_track_valid),
    .ready(fit_track_ready),
    .data (fit_track_beat)
);

// ---------------------------------------------------------------- track
bind pxt_track pxt_track_chk u_pxt_track_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fit_track_valid         (fit_track_valid),
    .fit_track_ready         (fit_track_ready),
    .fit_track_beat          (fit_track_beat),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match),
    .track_result_rec_valid  (track_result_rec_valid),
    .track_result_rec_ready  (track_result_rec_ready),
    .track_result_rec        (track_result_rec),
    .track_result_event_valid(track_result_event_valid),
    .track_result_event      (track_result_event),
    .track_count_ion_lost    (track_count_ion_lost)
);

// ---------------------------------------------------------------- assign
bind pxt_assign pxt_assign_chk u_pxt_assign_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match)
);

// ---------------------------------------------------------------- result
bind pxt_result pxt_result_chk u_pxt_result_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .track_result_rec_valid     (track_result_rec_valid),
    .track_result_rec_ready     (track_result_rec_ready),
    .track_result_rec           (track_result_rec),
    .track_result_event_valid   (track_result_event_valid),
    .track_result_event_kind    (track_result_event.kind),
    .regs_result_ring_slots     (regs_result_ring_slots),
    .regs_result_ring_clear     (regs_result_ring_clear),
    .result_regs_ring_head      (result_regs_ring_head),
    .m_axi_awvalid              (m_axi_awvalid),
    .m_axi_awready              (m_axi_awready),
    .m_axi_bvalid               (m_axi_bvalid),
    .m_axi_bready               (m_axi_bready),
    .m_axi_bresp                (m_axi_bresp),
    .m_axis_res_tvalid          (m_axis_res_tvalid),
    .m_axis_res_tready          (m_axis_res_tready),
    .m_axis_res_tdata           (m_axis_res_tdata),
    .m_axis_res_tlast           (m_axis_res_tlast),
    .result_count_record_written(result_count_record_written),
    .result_count_write_error   (result_count_write_error),
    .event_queue_count          (u_events.count_q)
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

// ---------------------------------------------------------------- regs
bind pxt_regs pxt_apb_chk u_pxt_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

bind pxt_regs pxt_regs_chk #(
    .StateW($bits(
        {enable_q, shadow_q, live_q, gate_q, ring_base_q, ring_slots_q, ring_tail_q, irq_enable}
    )),
    .ActiveW($bits(active_q))
) u_pxt_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .access(access),
    .pslverr(pslverr),
    .pwrite(pwrite),
    .ingest_regs_capture(ingest_regs_capture),
    .regs_ingest_commit_pending(regs_ingest_commit_pending),
    .tmpl_set(tmpl_set_q),
    .regs_result_ring_clear(regs_result_ring_clear),
    .writable_state({
      enable_q, shadow_q, live_q, gate_q, ring_base_q, ring_slots_q, ring_tail_q, irq_enable
    }),
    .active_state(active_q),
    .counters_value(counters_value),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);

// ---------------------------------------------------------------- top
bind pxt_top pxt_top_chk u_pxt_top_chk (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .frame_accepted (ingest_count_frame_accepted),
    .record_written (result_count_record_written),
    .record_overflow(result_count_record_overflow),
    .rec_valid      (track_result_rec_valid),
    .rec_ready      (track_result_rec_ready),
    .rec            (track_result_rec)
);
