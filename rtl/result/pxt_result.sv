// Result writer

module pxt_result
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                              state_result_rec_valid,
    output logic                              state_result_rec_ready,
    input  pxt_rec_word_t                     state_result_rec,
    input  logic                              track_result_event_valid,
    input  pxt_event_t                        track_result_event,
    input  logic                              ingest_result_err_valid,
    input  pxt_err_e                          ingest_result_err_code,
    input  logic              [FrameNumW-1:0] ingest_result_err_frame,
    input  logic                              perm_result_event_valid,
    input  pxt_event_t                        perm_result_event,
    input  logic                              perm_result_report_valid,
    output logic                              perm_result_report_ready,
    input  pxt_event_t                        perm_result_report,
    output logic                              result_perm_reorder_merged,
    input  pxt_state_report_t                 state_result_report,
    input  logic                              state_result_report_valid,

    input  logic [AxiAddrW-1:0] regs_result_ring_base,
    input  logic [SlotIdxW-1:0] regs_result_ring_slots,
    input  logic [SlotIdxW-1:0] regs_result_ring_tail,
    input  logic                regs_result_ring_clear,
    output logic [SlotIdxW-1:0] result_regs_ring_head,

    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [         1:0] m_axi_bresp,

    output logic                m_axis_res_tvalid,
    input  logic                m_axis_res_tready,
    output logic [ResDataW-1:0] m_axis_res_tdata,
    output logic                m_axis_res_tlast,

    output logic result_count_record_written,
    output logic result_count_record_overflow,
    output logic result_count_write_error,
    output logic result_count_event_dropped,
    output logic result_count_state_dropped
);

  logic       writer_events_valid;
  pxt_event_t writer_events_event;

  pxt_result_writer u_writer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .state_result_rec_valid      (state_result_rec_valid),
      .state_result_rec_ready      (state_result_rec_ready),
      .state_result_rec            (state_result_rec),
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
      .writer_events_valid         (writer_events_valid),
      .writer_events_event         (writer_events_event),
      .result_count_record_written (result_count_record_written),
      .result_count_record_overflow(result_count_record_overflow),
      .result_count_write_error    (result_count_write_error)
  );

  pxt_result_events u_events (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .writer_events_valid       (writer_events_valid),
      .writer_events_event       (writer_events_event),
      .track_result_event_valid  (track_result_event_valid),
      .track_result_event        (track_result_event),
      .ingest_result_err_valid   (ingest_result_err_valid),
      .ingest_result_err_code    (ingest_result_err_code),
      .ingest_result_err_frame   (ingest_result_err_frame),
      .perm_result_event_valid   (perm_result_event_valid),
      .perm_result_event         (perm_result_event),
      .perm_result_report_valid  (perm_result_report_valid),
      .perm_result_report        (perm_result_report),
      .state_result_report_valid (state_result_report_valid),
      .state_result_report       (state_result_report),
      .m_axis_res_tvalid         (m_axis_res_tvalid),
      .m_axis_res_tready         (m_axis_res_tready),
      .m_axis_res_tdata          (m_axis_res_tdata),
      .m_axis_res_tlast          (m_axis_res_tlast),
      .result_count_event_dropped(result_count_event_dropped),
      .result_count_state_dropped(result_count_state_dropped),
      .perm_result_report_ready  (perm_result_report_ready),
      .result_perm_reorder_merged(result_perm_reorder_merged)
  );

endmodule
