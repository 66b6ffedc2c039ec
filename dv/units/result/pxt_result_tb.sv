// Result unit testbench top

module pxt_result_tb
  import pxt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 rec_valid,
    output logic                                 rec_ready,
    input  logic [                FrameNumW-1:0] rec_frame_num,
    input  logic [                 AxiDataW-1:0] rec_data,
    input  logic                                 rec_header,
    input  logic                                 rec_last,
    input  logic                                 track_event_valid,
    input  logic [                 ResDataW-1:0] track_event,
    input  logic                                 err_valid,
    input  logic [                          3:0] err_code,
    input  logic [                FrameNumW-1:0] err_frame,
    input  logic                                 perm_event_valid,
    input  logic [                 ResDataW-1:0] perm_event,
    input  logic                                 perm_report_valid,
    output logic                                 perm_report_ready,
    input  logic [                 ResDataW-1:0] perm_report,
    output logic                                 perm_reorder_merged,
    input  logic                                 state_report_valid,
    input  logic [                FrameNumW-1:0] state_report_frame,
    input  logic [              StateBeatsW-1:0] state_report_beats,
    input  logic [StateMaxEvents*EvPayloadW-1:0] state_report_payload,
    input  logic [                 AxiAddrW-1:0] ring_base,
    input  logic [                 SlotIdxW-1:0] ring_slots,
    input  logic [                 SlotIdxW-1:0] ring_tail,
    input  logic                                 ring_clear,
    output logic [                 SlotIdxW-1:0] ring_head,
    output logic                                 awvalid,
    input  logic                                 awready,
    output logic [                 AxiAddrW-1:0] awaddr,
    output logic [                  AxiLenW-1:0] awlen,
    output logic                                 wvalid,
    input  logic                                 wready,
    output logic [                 AxiDataW-1:0] wdata,
    output logic                                 wlast,
    input  logic                                 bvalid,
    output logic                                 bready,
    input  logic [                          1:0] bresp,
    output logic                                 res_tvalid,
    input  logic                                 res_tready,
    output logic [                 ResDataW-1:0] res_tdata,
    output logic                                 res_tlast,
    output logic                                 count_record_written,
    output logic                                 count_record_overflow,
    output logic                                 count_write_error,
    output logic                                 count_event_dropped,
    output logic                                 count_state_dropped
);

  pxt_rec_word_t rec;
  pxt_state_report_t state_report;

  // Pack the record word
  assign rec.frame_num          = rec_frame_num;
  assign rec.data               = rec_data;
  assign rec.header             = rec_header;
  assign rec.last               = rec_last;

  // Pack the state report series
  assign state_report.frame_num = state_report_frame;
  assign state_report.beats     = state_report_beats;
  assign state_report.payload   = state_report_payload;

  pxt_result u_result (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .state_result_rec_valid      (rec_valid),
      .state_result_rec_ready      (rec_ready),
      .state_result_rec            (rec),
      .track_result_event_valid    (track_event_valid),
      .track_result_event          (pxt_event_t'(track_event)),
      .ingest_result_err_valid     (err_valid),
      .ingest_result_err_code      (pxt_err_e'(err_code)),
      .ingest_result_err_frame     (err_frame),
      .perm_result_event_valid     (perm_event_valid),
      .perm_result_event           (pxt_event_t'(perm_event)),
      .perm_result_report_valid    (perm_report_valid),
      .perm_result_report_ready    (perm_report_ready),
      .perm_result_report          (pxt_event_t'(perm_report)),
      .result_perm_reorder_merged  (perm_reorder_merged),
      .state_result_report_valid   (state_report_valid),
      .state_result_report         (state_report),
      .regs_result_ring_base       (ring_base),
      .regs_result_ring_slots      (ring_slots),
      .regs_result_ring_tail       (ring_tail),
      .regs_result_ring_clear      (ring_clear),
      .result_regs_ring_head       (ring_head),
      .m_axi_awvalid               (awvalid),
      .m_axi_awready               (awready),
      .m_axi_awaddr                (awaddr),
      .m_axi_awlen                 (awlen),
      .m_axi_wvalid                (wvalid),
      .m_axi_wready                (wready),
      .m_axi_wdata                 (wdata),
      .m_axi_wlast                 (wlast),
      .m_axi_bvalid                (bvalid),
      .m_axi_bready                (bready),
      .m_axi_bresp                 (bresp),
      .m_axis_res_tvalid           (res_tvalid),
      .m_axis_res_tready           (res_tready),
      .m_axis_res_tdata            (res_tdata),
      .m_axis_res_tlast            (res_tlast),
      .result_count_record_written (count_record_written),
      .result_count_record_overflow(count_record_overflow),
      .result_count_write_error    (count_write_error),
      .result_count_event_dropped  (count_event_dropped),
      .result_count_state_dropped  (count_state_dropped)
  );

endmodule
