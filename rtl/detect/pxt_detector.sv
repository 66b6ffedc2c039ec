// Background and detector unit

module pxt_detector
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ingest_det_ctx_valid,
    output logic                           ingest_det_ctx_ready,
    input  pxt_frame_ctx_t                 ingest_det_ctx,
    input  pxt_live_t                      regs_det_live,
    output logic                           det_store_req_valid,
    input  logic                           det_store_req_ready,
    output pxt_seg_req_t                   det_store_req,
    input  logic                           store_det_resp_valid,
    input  pxt_seg_resp_t                  store_det_resp,
    input  pxt_bank_state_t [NumBanks-1:0] store_det_bank_state,
    output logic                           det_store_release,
    output logic            [   BankW-1:0] det_store_release_bank,
    output logic                           det_match_valid,
    input  logic                           det_match_ready,
    output pxt_cand_beat_t                 det_match_beat,
    output logic                           det_count_cand_overflow
);

  // Control
  pxt_det_params_t                            ctrl_all_params;
  logic                                       ctrl_all_clear;
  logic            [  BankW-1:0]              ctrl_seq_bank;
  logic                                       ctrl_seq_start;
  logic                                       ctrl_cand_start;
  logic                                       ctrl_cand_abort;
  logic                                       ctrl_cand_done;
  logic                                       ctrl_cand_cal_error;
  logic                                       cand_ctrl_slot_free;
  logic                                       seq_ctrl_reads_done;
  logic                                       seq_ctrl_drained;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [BufCntW-1:0]              seq_ctrl_used;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       nms_ctrl_done;

  // Datapath
  logic                                       seq_colsum_valid;
  pxt_det_tag_t                               seq_colsum_tag;
  logic            [        1:0][   PixW-1:0] seq_colsum_enter;
  logic            [        1:0][   PixW-1:0] seq_colsum_centre;
  logic            [        1:0][   PixW-1:0] seq_colsum_leave;
  logic                                       colsum_box_valid;
  pxt_det_tag_t                               colsum_box_tag;
  logic            [        1:0][ColSumW-1:0] colsum_box_sum;
  logic            [        1:0][   PixW-1:0] colsum_box_pix;
  logic                                       box_gauss_valid;
  pxt_det_tag_t                               box_gauss_tag;
  logic            [        1:0][   PixW-1:0] box_gauss_diff;
  logic            [        1:0][   PixW-1:0] box_gauss_bg;
  logic                                       hgauss_vgauss_valid;
  pxt_det_tag_t                               hgauss_vgauss_tag;
  logic            [        1:0][ HorizW-1:0] hgauss_vgauss_horiz;
  logic            [        1:0][   PixW-1:0] hgauss_vgauss_bg;
  logic                                       vgauss_nms_valid;
  pxt_det_tag_t                               vgauss_nms_tag;
  logic            [        1:0][  PeakW-1:0] vgauss_nms_peak;
  logic            [        1:0][   PixW-1:0] vgauss_nms_bg;
  logic                                       nms_cand_valid;
  pxt_cand_t                                  nms_cand;

  pxt_det_frame_ctrl u_frame_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingest_det_ctx_valid  (ingest_det_ctx_valid),
      .ingest_det_ctx_ready  (ingest_det_ctx_ready),
      .ingest_det_ctx        (ingest_det_ctx),
      .regs_det_live         (regs_det_live),
      .store_det_bank_state  (store_det_bank_state),
      .store_det_resp_valid  (store_det_resp_valid),
      .store_det_resp_aborted(store_det_resp.aborted),
      .det_store_release     (det_store_release),
      .det_store_release_bank(det_store_release_bank),
      .ctrl_all_params       (ctrl_all_params),
      .ctrl_seq_bank         (ctrl_seq_bank),
      .ctrl_seq_start        (ctrl_seq_start),
      .ctrl_all_clear        (ctrl_all_clear),
      .seq_ctrl_reads_done   (seq_ctrl_reads_done),
      .seq_ctrl_drained      (seq_ctrl_drained),
      .nms_ctrl_done         (nms_ctrl_done),
      .ctrl_cand_start       (ctrl_cand_start),
      .ctrl_cand_abort       (ctrl_cand_abort),
      .ctrl_cand_done        (ctrl_cand_done),
      .ctrl_cand_cal_error   (ctrl_cand_cal_error),
      .cand_ctrl_slot_free   (cand_ctrl_slot_free)
  );

  pxt_det_read_seq u_read_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_seq_start      (ctrl_seq_start),
      .ctrl_seq_kill       (ctrl_all_clear),
      .ctrl_seq_bank       (ctrl_seq_bank),
      .ctrl_seq_params     (ctrl_all_params),
      .det_store_req_valid (det_store_req_valid),
      .det_store_req_ready (det_store_req_ready),
      .det_store_req       (det_store_req),
      .store_det_resp_valid(store_det_resp_valid),
      .store_det_resp      (store_det_resp),
      .seq_ctrl_reads_done (seq_ctrl_reads_done),
      .seq_ctrl_drained    (seq_ctrl_drained),
      .seq_ctrl_used       (seq_ctrl_used),
      .seq_colsum_valid    (seq_colsum_valid),
      .seq_colsum_tag      (seq_colsum_tag),
      .seq_colsum_enter    (seq_colsum_enter),
      .seq_colsum_centre   (seq_colsum_centre),
      .seq_colsum_leave    (seq_colsum_leave)
  );

  pxt_det_colsum u_colsum (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_all_clear    (ctrl_all_clear),
      .ctrl_colsum_radius(ctrl_all_params.radius),
      .seq_colsum_valid  (seq_colsum_valid),
      .seq_colsum_tag    (seq_colsum_tag),
      .seq_colsum_enter  (seq_colsum_enter),
      .seq_colsum_centre (seq_colsum_centre),
      .seq_colsum_leave  (seq_colsum_leave),
      .colsum_box_valid  (colsum_box_valid),
      .colsum_box_tag    (colsum_box_tag),
      .colsum_box_sum    (colsum_box_sum),
      .colsum_box_pix    (colsum_box_pix)
  );

  pxt_det_box u_box (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_all_clear  (ctrl_all_clear),
      .ctrl_box_params (ctrl_all_params),
      .colsum_box_valid(colsum_box_valid),
      .colsum_box_tag  (colsum_box_tag),
      .colsum_box_sum  (colsum_box_sum),
      .colsum_box_pix  (colsum_box_pix),
      .box_gauss_valid (box_gauss_valid),
      .box_gauss_tag   (box_gauss_tag),
      .box_gauss_diff  (box_gauss_diff),
      .box_gauss_bg    (box_gauss_bg)
  );

  pxt_det_hgauss u_hgauss (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_clear     (ctrl_all_clear),
      .ctrl_gauss_params  (ctrl_all_params),
      .box_gauss_valid    (box_gauss_valid),
      .box_gauss_tag      (box_gauss_tag),
      .box_gauss_diff     (box_gauss_diff),
      .box_gauss_bg       (box_gauss_bg),
      .hgauss_vgauss_valid(hgauss_vgauss_valid),
      .hgauss_vgauss_tag  (hgauss_vgauss_tag),
      .hgauss_vgauss_horiz(hgauss_vgauss_horiz),
      .hgauss_vgauss_bg   (hgauss_vgauss_bg)
  );

  pxt_det_vgauss u_vgauss (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_clear     (ctrl_all_clear),
      .ctrl_gauss_params  (ctrl_all_params),
      .hgauss_vgauss_valid(hgauss_vgauss_valid),
      .hgauss_vgauss_tag  (hgauss_vgauss_tag),
      .hgauss_vgauss_horiz(hgauss_vgauss_horiz),
      .hgauss_vgauss_bg   (hgauss_vgauss_bg),
      .vgauss_nms_valid   (vgauss_nms_valid),
      .vgauss_nms_tag     (vgauss_nms_tag),
      .vgauss_nms_peak    (vgauss_nms_peak),
      .vgauss_nms_bg      (vgauss_nms_bg)
  );

  pxt_det_nms u_nms (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_all_clear  (ctrl_all_clear),
      .ctrl_nms_params (ctrl_all_params),
      .vgauss_nms_valid(vgauss_nms_valid),
      .vgauss_nms_tag  (vgauss_nms_tag),
      .vgauss_nms_peak (vgauss_nms_peak),
      .vgauss_nms_bg   (vgauss_nms_bg),
      .nms_cand_valid  (nms_cand_valid),
      .nms_cand        (nms_cand),
      .nms_ctrl_done   (nms_ctrl_done)
  );

  pxt_det_cand_buf u_cand_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_cand_start        (ctrl_cand_start),
      .ctrl_cand_ctx          (ingest_det_ctx),
      .ctrl_cand_abort        (ctrl_cand_abort),
      .ctrl_cand_done         (ctrl_cand_done),
      .ctrl_cand_cal_error    (ctrl_cand_cal_error),
      .cand_ctrl_slot_free    (cand_ctrl_slot_free),
      .nms_cand_valid         (nms_cand_valid),
      .nms_cand               (nms_cand),
      .det_match_valid        (det_match_valid),
      .det_match_ready        (det_match_ready),
      .det_match_beat         (det_match_beat),
      .det_count_cand_overflow(det_count_cand_overflow)
  );

endmodule
