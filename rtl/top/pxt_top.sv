// Pyroxenite-ICT top level

module pxt_top
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pixel stream
    input  logic            s_axis_pix_tvalid,
    output logic            s_axis_pix_tready,
    input  logic [PixW-1:0] s_axis_pix_tdata,
    input  logic            s_axis_pix_tuser,
    input  logic            s_axis_pix_tlast,

    // AXI4 manager, write
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic [         3:0] m_axi_awqos,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    // verilator lint_off UNUSEDSIGNAL
    // Responses return in order on one ID, so the ID is not needed
    input  logic [  AxiIdW-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [         1:0] m_axi_bresp,

    // AXI4 manager, read
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [         3:0] m_axi_arqos,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // APB
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // Result stream
    output logic                m_axis_res_tvalid,
    input  logic                m_axis_res_tready,
    output logic [ResDataW-1:0] m_axis_res_tdata,
    output logic                m_axis_res_tlast,

    output logic irq
);

  logic                                                         rst_sync_n;

  // Registers
  logic                                                         regs_all_enable;
  pxt_cfg_t                                                     regs_ingest_cfg;
  logic                                                         regs_ingest_commit_pending;
  logic                                                         ingest_regs_capture;
  logic                                                         ingest_regs_frame_active;
  logic                                                         ingest_regs_frame_held;
  logic                                                         ingest_regs_frame_start;
  logic                                                         ingest_regs_frame_set;
  pxt_live_t                                                    regs_all_live;
  logic                         [       MaxIons-1:0][CostW-1:0] regs_track_gate;
  logic                         [      AxiAddrW-1:0]            regs_cal_offset_base;
  logic                         [      AxiAddrW-1:0]            regs_cal_gain_base;
  logic                         [              15:0]            regs_cal_stride;
  logic                         [      AxiAddrW-1:0]            regs_cal_bad_base;
  logic                         [              15:0]            regs_cal_bad_count;
  logic                                                         regs_match_tmpl_valid;
  logic                                                         match_regs_tmpl_ready;
  pxt_tmpl_req_t                                                regs_match_tmpl_req;
  logic                                                         match_regs_tmpl_rvalid;
  logic                         [     TmplCoefW-1:0]            match_regs_tmpl_rdata;
  logic                                                         match_regs_frame_done;
  logic                                                         match_regs_frame_set;
  logic                         [      AxiAddrW-1:0]            regs_result_ring_base;
  logic                         [      SlotIdxW-1:0]            regs_result_ring_slots;
  logic                         [      SlotIdxW-1:0]            regs_result_ring_tail;
  logic                                                         regs_result_ring_clear;
  logic                         [      SlotIdxW-1:0]            result_regs_ring_head;
  pxt_count_inc_t                                               all_regs_count;
  logic                                                         regs_state_level_req;
  logic                         [       IonIdxW+1:0]            regs_state_level_addr;
  logic                                                         state_regs_level_ack;
  logic                         [      ApbDataW-1:0]            state_regs_level_data;

  // Ingest and frame store
  logic                                                         store_ingest_bank_free;
  logic                         [         BankW-1:0]            store_ingest_bank;
  logic                                                         ingest_store_wr_valid;
  pxt_pix_wr_t                                                  ingest_store_wr;
  logic                         [        WidthW-1:0]            ingest_store_width;
  logic                         [       HeightW-1:0]            ingest_store_height;
  logic                                                         ingest_store_abort;
  logic                                                         ingest_store_cal_error;
  logic                                                         cal_ingest_valid;
  pxt_ingest_pkg::pxt_cal_pix_t                                 cal_ingest_pix;
  logic                                                         ingest_cal_take;
  logic                                                         ingest_cal_abort;
  logic                                                         ingest_count_cal_error;
  logic                                                         ingest_det_ctx_valid;
  logic                                                         ingest_det_ctx_ready;
  pxt_frame_ctx_t                                               ingest_det_ctx;
  logic                                                         ingest_count_frame_seen;
  logic                                                         ingest_count_frame_accepted;
  logic                         [NumAbortCauses-1:0]            ingest_count_abort_cause;
  logic                                                         ingest_count_flagged_pixel;
  logic                                                         ingest_result_err_valid;
  pxt_err_e                                                     ingest_result_err_code;
  logic                         [     FrameNumW-1:0]            ingest_result_err_frame;

  // Frame store readers
  logic                                                         det_store_req_valid;
  logic                                                         det_store_req_ready;
  pxt_seg_req_t                                                 det_store_req;
  logic                                                         store_det_resp_valid;
  pxt_seg_resp_t                                                store_det_resp;
  logic                                                         det_store_release;
  logic                         [         BankW-1:0]            det_store_release_bank;
  logic                                                         match_store_req_valid;
  pxt_seg_req_t                                                 match_store_req;
  logic                                                         match_store_req_ready;
  logic                                                         store_match_resp_valid;
  pxt_seg_resp_t                                                store_match_resp;
  logic                                                         match_store_release;
  logic                         [         BankW-1:0]            match_store_release_bank;
  logic                                                         state_store_req_valid;
  logic                                                         state_store_req_ready;
  pxt_seg_req_t                                                 state_store_req;
  logic                                                         store_state_resp_valid;
  pxt_seg_resp_t                                                store_state_resp;
  logic                                                         state_store_release;
  logic                         [         BankW-1:0]            state_store_release_bank;
  pxt_bank_state_t              [      NumBanks-1:0]            store_all_bank_state;

  // Candidates and ions
  logic                                                         det_match_valid;
  logic                                                         det_match_ready;
  pxt_cand_beat_t                                               det_match_beat;
  logic                                                         det_count_cand_overflow;
  logic                                                         match_fit_valid;
  logic                                                         match_fit_ready;
  pxt_fit_beat_t                                                match_fit_beat;
  logic                                                         fit_track_valid;
  logic                                                         fit_track_ready;
  pxt_ion_beat_t                                                fit_track_beat;

  // Tracking and assignment
  logic                                                         track_assign_job_valid;
  logic                                                         track_assign_job_ready;
  pxt_assign_job_t                                              track_assign_job;
  logic                                                         track_assign_cost_valid;
  logic                                                         track_assign_cost_ready;
  pxt_cost_row_t                                                track_assign_cost;
  logic                                                         assign_track_match_valid;
  logic                                                         assign_track_match_ready;
  pxt_match_t                                                   assign_track_match;
  logic                                                         track_count_ion_lost;
  logic                                                         track_count_ion_overflow;
  logic                                                         track_count_rot_coasted;
  logic                                                         track_count_rot_rejected;
  logic                                                         track_count_rot_lost;
  logic                         [        AngleW-1:0]            track_regs_rot_angle;
  logic signed                  [        AngleW-1:0]            track_regs_rot_rate;

  // Permutation search
  logic                                                         track_perm_job_valid;
  logic                                                         track_perm_job_ready;
  pxt_perm_job_t                                                track_perm_job;
  logic                                                         track_perm_site_valid;
  logic                                                         track_perm_site_ready;
  pxt_perm_site_t                                               track_perm_site;
  logic                                                         perm_track_answer_valid;
  logic                                                         perm_track_answer_ready;
  pxt_perm_answer_t                                             perm_track_answer;
  logic                                                         perm_result_event_valid;
  pxt_event_t                                                   perm_result_event;
  logic                                                         perm_result_report_valid;
  logic                                                         perm_result_report_ready;
  pxt_event_t                                                   perm_result_report;
  logic                                                         result_perm_reorder_merged;
  logic                                                         perm_count_reorder;
  logic                                                         perm_count_order_acquired;

  // State discriminator
  logic                                                         ingest_state_ctx_take;
  logic                                                         track_state_job_valid;
  logic                                                         track_state_job_ready;
  pxt_state_job_t                                               track_state_job;
  logic                                                         track_state_site_valid;
  logic                                                         track_state_site_ready;
  pxt_state_site_t                                              track_state_site;
  logic                                                         track_state_rec_valid;
  logic                                                         track_state_rec_ready;
  pxt_rec_word_t                                                track_state_rec;
  logic                                                         state_result_report_valid;
  pxt_state_report_t                                            state_result_report;

  // Results
  logic                                                         state_result_rec_valid;
  logic                                                         state_result_rec_ready;
  pxt_rec_word_t                                                state_result_rec;
  logic                                                         track_result_event_valid;
  pxt_event_t                                                   track_result_event;
  logic                                                         result_count_record_written;
  logic                                                         result_count_record_overflow;
  logic                                                         result_count_write_error;
  logic                                                         result_count_event_dropped;
  logic                                                         result_count_state_dropped;

  // Reset release
  pxt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Counter increments
  always_comb begin
    all_regs_count                 = '0;
    all_regs_count.frame_seen      = ingest_count_frame_seen;
    all_regs_count.frame_accepted  = ingest_count_frame_accepted;
    all_regs_count.abort_cause     = ingest_count_abort_cause;
    all_regs_count.flagged_pixel   = ingest_count_flagged_pixel;
    all_regs_count.cal_error       = ingest_count_cal_error;
    all_regs_count.cand_overflow   = det_count_cand_overflow;
    all_regs_count.ion_lost        = track_count_ion_lost;
    all_regs_count.ion_overflow    = track_count_ion_overflow;
    all_regs_count.reorder         = perm_count_reorder;
    all_regs_count.order_acquired  = perm_count_order_acquired;
    all_regs_count.record_written  = result_count_record_written;
    all_regs_count.record_overflow = result_count_record_overflow;
    all_regs_count.write_error     = result_count_write_error;
    all_regs_count.event_dropped   = result_count_event_dropped;
    all_regs_count.state_dropped   = result_count_state_dropped;
    all_regs_count.rot_coasted     = track_count_rot_coasted;
    all_regs_count.rot_rejected    = track_count_rot_rejected;
    all_regs_count.rot_lost        = track_count_rot_lost;
  end

  pxt_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .regs_all_enable           (regs_all_enable),
      .regs_ingest_cfg           (regs_ingest_cfg),
      .regs_ingest_commit_pending(regs_ingest_commit_pending),
      .ingest_regs_capture       (ingest_regs_capture),
      .ingest_regs_frame_active  (ingest_regs_frame_active),
      .ingest_regs_frame_held    (ingest_regs_frame_held),
      .ingest_regs_frame_start   (ingest_regs_frame_start),
      .ingest_regs_frame_set     (ingest_regs_frame_set),
      .regs_all_live             (regs_all_live),
      .regs_cal_offset_base      (regs_cal_offset_base),
      .regs_cal_gain_base        (regs_cal_gain_base),
      .regs_cal_stride           (regs_cal_stride),
      .regs_cal_bad_base         (regs_cal_bad_base),
      .regs_cal_bad_count        (regs_cal_bad_count),
      .regs_match_tmpl_valid     (regs_match_tmpl_valid),
      .match_regs_tmpl_ready     (match_regs_tmpl_ready),
      .regs_match_tmpl_req       (regs_match_tmpl_req),
      .match_regs_tmpl_rvalid    (match_regs_tmpl_rvalid),
      .match_regs_tmpl_rdata     (match_regs_tmpl_rdata),
      .match_regs_frame_done     (match_regs_frame_done),
      .match_regs_frame_set      (match_regs_frame_set),
      .regs_track_gate           (regs_track_gate),
      .regs_result_ring_base     (regs_result_ring_base),
      .regs_result_ring_slots    (regs_result_ring_slots),
      .regs_result_ring_tail     (regs_result_ring_tail),
      .regs_result_ring_clear    (regs_result_ring_clear),
      .result_regs_ring_head     (result_regs_ring_head),
      .regs_state_level_req      (regs_state_level_req),
      .regs_state_level_addr     (regs_state_level_addr),
      .state_regs_level_ack      (state_regs_level_ack),
      .state_regs_level_data     (state_regs_level_data),
      .track_regs_rot_angle      (track_regs_rot_angle),
      .track_regs_rot_rate       (track_regs_rot_rate),
      .all_regs_count            (all_regs_count),
      .irq                       (irq)
  );

  pxt_ingest u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .s_axis_pix_tvalid          (s_axis_pix_tvalid),
      .s_axis_pix_tready          (s_axis_pix_tready),
      .s_axis_pix_tdata           (s_axis_pix_tdata),
      .s_axis_pix_tuser           (s_axis_pix_tuser),
      .s_axis_pix_tlast           (s_axis_pix_tlast),
      .regs_ingest_enable         (regs_all_enable),
      .regs_ingest_cfg            (regs_ingest_cfg),
      .regs_ingest_commit_pending (regs_ingest_commit_pending),
      .ingest_regs_capture        (ingest_regs_capture),
      .ingest_regs_frame_active   (ingest_regs_frame_active),
      .ingest_regs_frame_held     (ingest_regs_frame_held),
      .ingest_regs_frame_start    (ingest_regs_frame_start),
      .ingest_regs_frame_set      (ingest_regs_frame_set),
      .regs_ingest_live           (regs_all_live),
      .store_ingest_bank_free     (store_ingest_bank_free),
      .store_ingest_bank          (store_ingest_bank),
      .cal_ingest_valid           (cal_ingest_valid),
      .cal_ingest_pix             (cal_ingest_pix),
      .ingest_cal_take            (ingest_cal_take),
      .ingest_cal_abort           (ingest_cal_abort),
      .ingest_store_wr_valid      (ingest_store_wr_valid),
      .ingest_store_wr            (ingest_store_wr),
      .ingest_store_width         (ingest_store_width),
      .ingest_store_height        (ingest_store_height),
      .ingest_store_abort         (ingest_store_abort),
      .ingest_store_cal_error     (ingest_store_cal_error),
      .ingest_det_ctx_valid       (ingest_det_ctx_valid),
      .ingest_det_ctx_ready       (ingest_det_ctx_ready),
      .ingest_det_ctx             (ingest_det_ctx),
      .ingest_count_frame_seen    (ingest_count_frame_seen),
      .ingest_count_frame_accepted(ingest_count_frame_accepted),
      .ingest_count_abort_cause   (ingest_count_abort_cause),
      .ingest_count_flagged_pixel (ingest_count_flagged_pixel),
      .ingest_count_cal_error     (ingest_count_cal_error),
      .ingest_result_err_valid    (ingest_result_err_valid),
      .ingest_result_err_code     (ingest_result_err_code),
      .ingest_result_err_frame    (ingest_result_err_frame)
  );

  pxt_cal_fetch u_cal_fetch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arlock           (m_axi_arlock),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arqos            (m_axi_arqos),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .regs_cal_cfg           (regs_ingest_cfg),
      .regs_cal_live          (regs_all_live),
      .regs_cal_commit_pending(regs_ingest_commit_pending),
      .ingest_regs_capture    (ingest_regs_capture),
      .regs_cal_offset_base   (regs_cal_offset_base),
      .regs_cal_gain_base     (regs_cal_gain_base),
      .regs_cal_stride        (regs_cal_stride),
      .regs_cal_bad_base      (regs_cal_bad_base),
      .regs_cal_bad_count     (regs_cal_bad_count),
      .cal_ingest_valid       (cal_ingest_valid),
      .cal_ingest_pix         (cal_ingest_pix),
      .ingest_cal_take        (ingest_cal_take),
      .ingest_cal_abort       (ingest_cal_abort)
  );

  pxt_frame_store u_frame_store (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .store_ingest_bank_free  (store_ingest_bank_free),
      .store_ingest_bank       (store_ingest_bank),
      .ingest_store_wr_valid   (ingest_store_wr_valid),
      .ingest_store_wr         (ingest_store_wr),
      .ingest_store_width      (ingest_store_width),
      .ingest_store_height     (ingest_store_height),
      .ingest_store_abort      (ingest_store_abort),
      .ingest_store_cal_error  (ingest_store_cal_error),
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
      .state_store_req_valid   (state_store_req_valid),
      .state_store_req_ready   (state_store_req_ready),
      .state_store_req         (state_store_req),
      .store_state_resp_valid  (store_state_resp_valid),
      .store_state_resp        (store_state_resp),
      .state_store_release     (state_store_release),
      .state_store_release_bank(state_store_release_bank),
      .store_all_bank_state    (store_all_bank_state)
  );

  pxt_detector u_detector (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ingest_det_ctx_valid   (ingest_det_ctx_valid),
      .ingest_det_ctx_ready   (ingest_det_ctx_ready),
      .ingest_det_ctx         (ingest_det_ctx),
      .regs_det_live          (regs_all_live),
      .det_store_req_valid    (det_store_req_valid),
      .det_store_req_ready    (det_store_req_ready),
      .det_store_req          (det_store_req),
      .store_det_resp_valid   (store_det_resp_valid),
      .store_det_resp         (store_det_resp),
      .store_det_bank_state   (store_all_bank_state),
      .det_store_release      (det_store_release),
      .det_store_release_bank (det_store_release_bank),
      .det_match_valid        (det_match_valid),
      .det_match_ready        (det_match_ready),
      .det_match_beat         (det_match_beat),
      .det_count_cand_overflow(det_count_cand_overflow)
  );

  pxt_matcher u_matcher (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .det_match_valid         (det_match_valid),
      .det_match_ready         (det_match_ready),
      .det_match_beat          (det_match_beat),
      .match_store_req_valid   (match_store_req_valid),
      .match_store_req_ready   (match_store_req_ready),
      .match_store_req         (match_store_req),
      .store_match_resp_valid  (store_match_resp_valid),
      .store_match_resp        (store_match_resp),
      .match_store_release     (match_store_release),
      .match_store_release_bank(match_store_release_bank),
      .store_match_bank_state  (store_all_bank_state),
      .regs_match_live         (regs_all_live),
      .regs_match_tmpl_valid   (regs_match_tmpl_valid),
      .match_regs_tmpl_ready   (match_regs_tmpl_ready),
      .regs_match_tmpl_req     (regs_match_tmpl_req),
      .match_regs_tmpl_rvalid  (match_regs_tmpl_rvalid),
      .match_regs_tmpl_rdata   (match_regs_tmpl_rdata),
      .match_regs_frame_done   (match_regs_frame_done),
      .match_regs_frame_set    (match_regs_frame_set),
      .match_fit_valid         (match_fit_valid),
      .match_fit_ready         (match_fit_ready),
      .match_fit_beat          (match_fit_beat)
  );

  pxt_fitter u_fitter (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .match_fit_valid(match_fit_valid),
      .match_fit_ready(match_fit_ready),
      .match_fit_beat (match_fit_beat),
      .regs_fit_live  (regs_all_live),
      .fit_track_valid(fit_track_valid),
      .fit_track_ready(fit_track_ready),
      .fit_track_beat (fit_track_beat)
  );

  pxt_track u_track (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .fit_track_valid         (fit_track_valid),
      .fit_track_ready         (fit_track_ready),
      .fit_track_beat          (fit_track_beat),
      .regs_track_live         (regs_all_live),
      .regs_track_gate         (regs_track_gate),
      .track_assign_job_valid  (track_assign_job_valid),
      .track_assign_job_ready  (track_assign_job_ready),
      .track_assign_job        (track_assign_job),
      .track_assign_cost_valid (track_assign_cost_valid),
      .track_assign_cost_ready (track_assign_cost_ready),
      .track_assign_cost       (track_assign_cost),
      .assign_track_match_valid(assign_track_match_valid),
      .assign_track_match_ready(assign_track_match_ready),
      .assign_track_match      (assign_track_match),
      .track_state_job_valid   (track_state_job_valid),
      .track_state_job_ready   (track_state_job_ready),
      .track_state_job         (track_state_job),
      .track_state_site_valid  (track_state_site_valid),
      .track_state_site_ready  (track_state_site_ready),
      .track_state_site        (track_state_site),
      .track_result_rec_valid  (track_state_rec_valid),
      .track_result_rec_ready  (track_state_rec_ready),
      .track_result_rec        (track_state_rec),
      .track_result_event_valid(track_result_event_valid),
      .track_result_event      (track_result_event),
      .track_count_ion_lost    (track_count_ion_lost),
      .track_count_ion_overflow(track_count_ion_overflow),
      .track_count_rot_coasted (track_count_rot_coasted),
      .track_count_rot_rejected(track_count_rot_rejected),
      .track_count_rot_lost    (track_count_rot_lost),
      .track_regs_rot_angle    (track_regs_rot_angle),
      .track_regs_rot_rate     (track_regs_rot_rate),
      .track_perm_job_valid    (track_perm_job_valid),
      .track_perm_job_ready    (track_perm_job_ready),
      .track_perm_job          (track_perm_job),
      .track_perm_site_valid   (track_perm_site_valid),
      .track_perm_site_ready   (track_perm_site_ready),
      .track_perm_site         (track_perm_site),
      .perm_track_answer_valid (perm_track_answer_valid),
      .perm_track_answer_ready (perm_track_answer_ready),
      .perm_track_answer       (perm_track_answer)
  );

  pxt_perm u_perm (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .track_perm_job_valid      (track_perm_job_valid),
      .track_perm_job_ready      (track_perm_job_ready),
      .track_perm_job            (track_perm_job),
      .track_perm_site_valid     (track_perm_site_valid),
      .track_perm_site_ready     (track_perm_site_ready),
      .track_perm_site           (track_perm_site),
      .perm_track_answer_valid   (perm_track_answer_valid),
      .perm_track_answer_ready   (perm_track_answer_ready),
      .perm_track_answer         (perm_track_answer),
      .perm_result_event_valid   (perm_result_event_valid),
      .perm_result_event         (perm_result_event),
      .perm_result_report_valid  (perm_result_report_valid),
      .perm_result_report_ready  (perm_result_report_ready),
      .perm_result_report        (perm_result_report),
      .result_perm_reorder_merged(result_perm_reorder_merged),
      .perm_count_reorder        (perm_count_reorder),
      .perm_count_order_acquired (perm_count_order_acquired)
  );

  pxt_assign u_assign (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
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

  // The discriminator takes each frame context with the detector
  assign ingest_state_ctx_take = ingest_det_ctx_valid && ingest_det_ctx_ready;

  pxt_state u_state (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ingest_state_ctx_take    (ingest_state_ctx_take),
      .ingest_state_ctx         (ingest_det_ctx),
      .regs_state_live          (regs_all_live),
      .store_state_bank_state   (store_all_bank_state),
      .state_store_req_valid    (state_store_req_valid),
      .state_store_req_ready    (state_store_req_ready),
      .state_store_req          (state_store_req),
      .store_state_resp_valid   (store_state_resp_valid),
      .store_state_resp         (store_state_resp),
      .state_store_release      (state_store_release),
      .state_store_release_bank (state_store_release_bank),
      .track_state_job_valid    (track_state_job_valid),
      .track_state_job_ready    (track_state_job_ready),
      .track_state_job          (track_state_job),
      .track_state_site_valid   (track_state_site_valid),
      .track_state_site_ready   (track_state_site_ready),
      .track_state_site         (track_state_site),
      .track_state_rec_valid    (track_state_rec_valid),
      .track_state_rec_ready    (track_state_rec_ready),
      .track_state_rec          (track_state_rec),
      .state_result_rec_valid   (state_result_rec_valid),
      .state_result_rec_ready   (state_result_rec_ready),
      .state_result_rec         (state_result_rec),
      .state_result_report_valid(state_result_report_valid),
      .state_result_report      (state_result_report),
      .regs_state_level_req     (regs_state_level_req),
      .regs_state_level_addr    (regs_state_level_addr),
      .state_regs_level_ack     (state_regs_level_ack),
      .state_regs_level_data    (state_regs_level_data)
  );

  pxt_result u_result (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .state_result_rec_valid      (state_result_rec_valid),
      .state_result_rec_ready      (state_result_rec_ready),
      .state_result_rec            (state_result_rec),
      .track_result_event_valid    (track_result_event_valid),
      .track_result_event          (track_result_event),
      .ingest_result_err_valid     (ingest_result_err_valid),
      .ingest_result_err_code      (ingest_result_err_code),
      .ingest_result_err_frame     (ingest_result_err_frame),
      .perm_result_event_valid     (perm_result_event_valid),
      .perm_result_event           (perm_result_event),
      .perm_result_report_valid    (perm_result_report_valid),
      .perm_result_report_ready    (perm_result_report_ready),
      .perm_result_report          (perm_result_report),
      .result_perm_reorder_merged  (result_perm_reorder_merged),
      .state_result_report_valid   (state_result_report_valid),
      .state_result_report         (state_result_report),
      .regs_result_ring_base       (regs_result_ring_base),
      .regs_result_ring_slots      (regs_result_ring_slots),
      .regs_result_ring_tail       (regs_result_ring_tail),
      .regs_result_ring_clear      (regs_result_ring_clear),
      .result_regs_ring_head       (result_regs_ring_head),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wlast                 (m_axi_wlast),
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
      .result_count_event_dropped  (result_count_event_dropped),
      .result_count_state_dropped  (result_count_state_dropped)
  );

  // Fixed write attributes: one ID, full-width INCR bursts
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wstrb   = '1;

endmodule
