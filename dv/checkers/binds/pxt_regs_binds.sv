// Register checker binds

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
        {
          enable_q,
          shadow_q,
          live_q,
          cal_offset_base_q,
          cal_gain_base_q,
          cal_stride_q,
          cal_bad_base_q,
          cal_bad_count_q,
          gate_q,
          ring_base_q,
          ring_slots_q,
          ring_tail_q,
          irq_enable
        }
    )),
    .ActiveW($bits(active_q)),
    .NumCounters(NumCounters)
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
      enable_q,
      shadow_q,
      live_q,
      cal_offset_base_q,
      cal_gain_base_q,
      cal_stride_q,
      cal_bad_base_q,
      cal_bad_count_q,
      gate_q,
      ring_base_q,
      ring_slots_q,
      ring_tail_q,
      irq_enable
    }),
    .active_state(active_q),
    .counters_value(counters_value),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq),
    .regs_match_tmpl_valid(regs_match_tmpl_valid),
    .match_regs_tmpl_ready(match_regs_tmpl_ready),
    .regs_match_tmpl_req(regs_match_tmpl_req),
    .match_regs_tmpl_rvalid(match_regs_tmpl_rvalid),
    .tmpl_wait(u_tmpl.wait_q),
    .ingest_regs_frame_start(ingest_regs_frame_start),
    .ingest_regs_frame_set(ingest_regs_frame_set),
    .match_regs_frame_done(match_regs_frame_done),
    .match_regs_frame_set(match_regs_frame_set),
    .in_flight(u_tmpl.in_flight_q),
    .state_aperture(live_q.state.aperture),
    .state_band_low(live_q.state.band_low),
    .state_band_high(live_q.state.band_high),
    .regs_state_level_req(regs_state_level_req),
    .regs_state_level_addr(regs_state_level_addr),
    .state_regs_level_ack(state_regs_level_ack),
    .level_wait(access && level_q && !pready),
    .motion_rounds(live_q.motion.rounds),
    .shadow_mode(shadow_q.mode),
    .active_mode(active_q.mode),
    .rot_min_tracks(live_q.rot.min_tracks),
    .rot_coast(live_q.rot.coast)
);
