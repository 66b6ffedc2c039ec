// Ingest and ion bypass test harness

module pxt_ingest_tb
  import pxt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 s_axis_pix_tvalid,
    output logic                                 s_axis_pix_tready,
    input  logic [                     PixW-1:0] s_axis_pix_tdata,
    input  logic                                 s_axis_pix_tuser,
    input  logic                                 s_axis_pix_tlast,
    input  logic                                 regs_ingest_enable,
    input  logic [         $bits(pxt_cfg_t)-1:0] regs_ingest_cfg,
    input  logic                                 regs_ingest_commit_pending,
    output logic                                 ingest_regs_capture,
    input  logic [                     PixW-1:0] regs_cal_offset,
    input  logic [                    GainW-1:0] regs_cal_gain,
    input  logic                                 store_ingest_bank_free,
    input  logic [                    BankW-1:0] store_ingest_bank,
    output logic                                 ingest_store_wr_valid,
    output logic                                 ingest_store_wr_sof,
    output logic                                 ingest_store_wr_eol,
    output logic                                 ingest_store_wr_eof,
    output logic [                       XW-1:0] ingest_store_wr_x,
    output logic [                       YW-1:0] ingest_store_wr_y,
    output logic [                     PixW-1:0] ingest_store_wr_data,
    output logic [                   WidthW-1:0] ingest_store_width,
    output logic [                  HeightW-1:0] ingest_store_height,
    output logic                                 ingest_store_abort,
    output logic                                 ingest_det_ctx_valid,
    input  logic                                 ingest_det_ctx_ready,
    output logic [                FrameNumW-1:0] ingest_det_ctx_frame_num,
    output logic [                    BankW-1:0] ingest_det_ctx_bank,
    output logic [         $bits(pxt_cfg_t)-1:0] ingest_det_ctx_cfg,
    output logic [$bits(pxt_frame_status_t)-1:0] ingest_det_ctx_status,
    output logic                                 ingest_count_frame_seen,
    output logic                                 ingest_count_frame_accepted,
    output logic [           NumAbortCauses-1:0] ingest_count_abort_cause,
    output logic                                 ingest_count_flagged_pixel,
    output logic                                 ingest_result_err_valid,
    output logic [                          3:0] ingest_result_err_code,
    output logic [                FrameNumW-1:0] ingest_result_err_frame,
    input  logic                                 det_match_valid,
    output logic                                 det_match_ready,
    input  logic [   $bits(pxt_cand_beat_t)-1:0] det_match_beat,
    output logic                                 match_store_release,
    output logic [                    BankW-1:0] match_store_release_bank,
    output logic                                 fit_track_valid,
    input  logic                                 fit_track_ready,
    output logic [    $bits(pxt_ion_beat_t)-1:0] fit_track_beat
);

  logic           rst_sync_n;
  pxt_live_t      live;
  pxt_pix_wr_t    store_wr;
  pxt_frame_ctx_t det_ctx;
  pxt_err_e       err_code;
  pxt_ion_beat_t  ion_beat;

  pxt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Fill the live fields that ingest must not use with ones
  always_comb begin
    live            = '1;
    live.cal_offset = regs_cal_offset;
    live.cal_gain   = regs_cal_gain;
  end

  pxt_ingest u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .s_axis_pix_tvalid          (s_axis_pix_tvalid),
      .s_axis_pix_tready          (s_axis_pix_tready),
      .s_axis_pix_tdata           (s_axis_pix_tdata),
      .s_axis_pix_tuser           (s_axis_pix_tuser),
      .s_axis_pix_tlast           (s_axis_pix_tlast),
      .regs_ingest_enable         (regs_ingest_enable),
      .regs_ingest_cfg            (pxt_cfg_t'(regs_ingest_cfg)),
      .regs_ingest_commit_pending (regs_ingest_commit_pending),
      .ingest_regs_capture        (ingest_regs_capture),
      .ingest_regs_frame_active   (),
      .regs_ingest_live           (live),
      .store_ingest_bank_free     (store_ingest_bank_free),
      .store_ingest_bank          (store_ingest_bank),
      .ingest_store_wr_valid      (ingest_store_wr_valid),
      .ingest_store_wr            (store_wr),
      .ingest_store_width         (ingest_store_width),
      .ingest_store_height        (ingest_store_height),
      .ingest_store_abort         (ingest_store_abort),
      .ingest_det_ctx_valid       (ingest_det_ctx_valid),
      .ingest_det_ctx_ready       (ingest_det_ctx_ready),
      .ingest_det_ctx             (det_ctx),
      .ingest_count_frame_seen    (ingest_count_frame_seen),
      .ingest_count_frame_accepted(ingest_count_frame_accepted),
      .ingest_count_abort_cause   (ingest_count_abort_cause),
      .ingest_count_flagged_pixel (ingest_count_flagged_pixel),
      .ingest_result_err_valid    (ingest_result_err_valid),
      .ingest_result_err_code     (err_code),
      .ingest_result_err_frame    (ingest_result_err_frame)
  );

  assign ingest_store_wr_sof      = store_wr.sof;
  assign ingest_store_wr_eol      = store_wr.eol;
  assign ingest_store_wr_eof      = store_wr.eof;
  assign ingest_store_wr_x        = store_wr.x;
  assign ingest_store_wr_y        = store_wr.y;
  assign ingest_store_wr_data     = store_wr.data;
  assign ingest_det_ctx_frame_num = det_ctx.frame_num;
  assign ingest_det_ctx_bank      = det_ctx.bank;
  assign ingest_det_ctx_cfg       = det_ctx.cfg;
  assign ingest_det_ctx_status    = det_ctx.status;
  assign ingest_result_err_code   = err_code;

  pxt_ion_bypass u_ion_bypass (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .det_match_valid         (det_match_valid),
      .det_match_ready         (det_match_ready),
      .det_match_beat          (pxt_cand_beat_t'(det_match_beat)),
      .match_store_release     (match_store_release),
      .match_store_release_bank(match_store_release_bank),
      .fit_track_valid         (fit_track_valid),
      .fit_track_ready         (fit_track_ready),
      .fit_track_beat          (ion_beat)
  );

  assign fit_track_beat = ion_beat;

endmodule
