// Ingest test harness

module pxt_ingest_tb
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
  import pxt_cal_pkg::*;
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
    input  logic                                 regs_cal_enable,
    input  logic [                 AxiAddrW-1:0] regs_cal_offset_base,
    input  logic [                 AxiAddrW-1:0] regs_cal_gain_base,
    input  logic [                  StrideW-1:0] regs_cal_stride,
    input  logic [                 AxiAddrW-1:0] regs_cal_bad_base,
    input  logic [               ListCountW-1:0] regs_cal_bad_count,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    output logic [                 AxiAddrW-1:0] m_axi_araddr,
    output logic [                  AxiLenW-1:0] m_axi_arlen,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    input  logic [                 AxiDataW-1:0] m_axi_rdata,
    input  logic [                          1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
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
    output logic [                FrameNumW-1:0] ingest_result_err_frame
);

  logic           rst_sync_n;
  pxt_live_t      live;
  pxt_pix_wr_t    store_wr;
  pxt_frame_ctx_t det_ctx;
  pxt_err_e       err_code;
  logic           cal_valid;
  pxt_cal_pix_t   cal_pix;
  logic           cal_take;
  logic           cal_abort;

  pxt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Fill the live fields that ingest must not use with ones
  always_comb begin
    live            = '1;
    live.cal_enable = regs_cal_enable;
    live.cal_offset = regs_cal_offset;
    live.cal_gain   = regs_cal_gain;
  end

  // Read channel, answered by the testbench
  pxt_cal_fetch u_cal_fetch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (),
      .m_axi_arburst          (),
      .m_axi_arlock           (),
      .m_axi_arcache          (),
      .m_axi_arprot           (),
      .m_axi_arqos            (),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              ('0),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .regs_cal_cfg           (pxt_cfg_t'(regs_ingest_cfg)),
      .regs_cal_commit_pending(regs_ingest_commit_pending),
      .ingest_regs_capture    (ingest_regs_capture),
      .regs_cal_live          (live),
      .regs_cal_offset_base   (regs_cal_offset_base),
      .regs_cal_gain_base     (regs_cal_gain_base),
      .regs_cal_stride        (regs_cal_stride),
      .regs_cal_bad_base      (regs_cal_bad_base),
      .regs_cal_bad_count     (regs_cal_bad_count),
      .cal_ingest_valid       (cal_valid),
      .cal_ingest_pix         (cal_pix),
      .ingest_cal_take        (cal_take),
      .ingest_cal_abort       (cal_abort)
  );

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
      .ingest_regs_frame_held     (),
      .ingest_regs_frame_start    (),
      .ingest_regs_frame_set      (),
      .regs_ingest_live           (live),
      .store_ingest_bank_free     (store_ingest_bank_free),
      .store_ingest_bank          (store_ingest_bank),
      .cal_ingest_valid           (cal_valid),
      .cal_ingest_pix             (cal_pix),
      .ingest_cal_take            (cal_take),
      .ingest_cal_abort           (cal_abort),
      .ingest_store_wr_valid      (ingest_store_wr_valid),
      .ingest_store_wr            (store_wr),
      .ingest_store_width         (ingest_store_width),
      .ingest_store_height        (ingest_store_height),
      .ingest_store_abort         (ingest_store_abort),
      .ingest_store_cal_error     (),
      .ingest_det_ctx_valid       (ingest_det_ctx_valid),
      .ingest_det_ctx_ready       (ingest_det_ctx_ready),
      .ingest_det_ctx             (det_ctx),
      .ingest_count_frame_seen    (ingest_count_frame_seen),
      .ingest_count_frame_accepted(ingest_count_frame_accepted),
      .ingest_count_abort_cause   (ingest_count_abort_cause),
      .ingest_count_flagged_pixel (ingest_count_flagged_pixel),
      .ingest_count_cal_error     (),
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

endmodule
