// Search events and order reports

module pxt_perm_events
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 events_frame_valid,
    input  logic [FrameNumW-1:0] events_frame_num,
    input  logic                 events_declare,
    // The fourth index of a double exchange does not fit the payload
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_perm_code_t       events_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  IonCntW-1:0] events_acquired,
    input  logic [  IonCntW-1:0] events_confirmed,
    input  pxt_perm_snap_t       events_snap,
    output logic                 perm_result_event_valid,
    output pxt_event_t           perm_result_event,
    output logic                 perm_result_report_valid,
    input  logic                 perm_result_report_ready,
    output pxt_event_t           perm_result_report,
    input  logic                 result_perm_reorder_merged
);

  localparam int unsigned ReportSites = 6;
  localparam int unsigned ReportIdxW = 4;
  localparam int unsigned QuietCycles = 4;
  localparam logic [EvMergeW-1:0] MergeMax = '1;

  // Reorder waiting for a series to finish
  logic                               hold_valid_q;
  logic           [   EvMergeW-1:0]   hold_count_q;
  logic           [ EvPayloadW-1:0]   hold_payload_q;
  logic           [  FrameNumW-1:0]   hold_frame_q;
  logic                               hold_double_q;
  pxt_perm_snap_t                     hold_snap_q;

  // Order of the last reorder raised, and its series
  pxt_perm_snap_t                     sent_snap_q;
  logic           [  FrameNumW-1:0]   sent_frame_q;
  logic                               owed_q;
  logic                               series_q;
  logic           [ ReportIdxW-1:0]   report_q;
  logic           [            2:0]   quiet_q;

  logic                               acq_valid_q;
  logic           [ EvPayloadW-1:0]   acq_payload_q;
  logic           [  FrameNumW-1:0]   acq_frame_q;

  logic                               event_valid_q;
  pxt_event_t                         event_q;

  logic                               reorder_new;
  logic                               reorder_busy;
  logic                               release_hold;
  logic                               raise_new;
  logic           [ EvPayloadW-1:0]   new_payload;
  logic                               report_fire;
  logic                               report_last;
  logic           [ EvPayloadW-1:0]   report_payload;

  assign reorder_new  = events_frame_valid && events_declare;
  assign reorder_busy = owed_q || series_q || hold_valid_q || (quiet_q != '0);
  assign raise_new    = reorder_new && !reorder_busy;
  assign release_hold = hold_valid_q && !owed_q && !series_q && (quiet_q == '0) &&
      !events_frame_valid && !acq_valid_q;

  always_comb begin
    new_payload        = '0;
    new_payload[23:21] = events_code.kind;
    new_payload[20:15] = events_code.a;
    new_payload[14:9]  = events_code.b;
    new_payload[8:3]   = events_code.c;
  end

  // Raise, hold or merge reorders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      hold_count_q  <= '0;
      owed_q        <= 1'b0;
      series_q      <= 1'b0;
      report_q      <= '0;
      quiet_q       <= '0;
      acq_valid_q   <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
      sent_frame_q  <= '0;
    end else begin
      event_valid_q <= 1'b0;
      acq_valid_q   <= 1'b0;
      if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end

      if (raise_new) begin
        event_valid_q     <= 1'b1;
        event_q.kind      <= EvReorder;
        event_q.merged    <= '0;
        event_q.payload   <= new_payload;
        event_q.frame_num <= events_frame_num;
        sent_frame_q      <= events_frame_num;
        owed_q            <= (events_code.kind == HypDoubleExch);
        quiet_q           <= 3'(QuietCycles);
      end else if (reorder_new) begin
        hold_valid_q   <= 1'b1;
        hold_payload_q <= new_payload;
        hold_frame_q   <= events_frame_num;
        if (!hold_valid_q) begin
          hold_count_q  <= EvMergeW'(1);
          hold_double_q <= (events_code.kind == HypDoubleExch);
        end else begin
          hold_double_q <= hold_double_q || (events_code.kind == HypDoubleExch);
          if (hold_count_q != MergeMax) begin
            hold_count_q <= hold_count_q + 1'b1;
          end
        end
      end else if (release_hold) begin
        hold_valid_q      <= 1'b0;
        event_valid_q     <= 1'b1;
        event_q.kind      <= EvReorder;
        event_q.merged    <= (hold_count_q == EvMergeW'(1)) ? '0 : hold_count_q;
        event_q.payload   <= hold_payload_q;
        event_q.frame_num <= hold_frame_q;
        sent_frame_q      <= hold_frame_q;
        owed_q            <= hold_double_q || (hold_count_q != EvMergeW'(1));
        quiet_q           <= 3'(QuietCycles);
      end else if (acq_valid_q) begin
        event_valid_q     <= 1'b1;
        event_q.kind      <= EvOrderAcquired;
        event_q.merged    <= '0;
        event_q.payload   <= acq_payload_q;
        event_q.frame_num <= acq_frame_q;
      end

      // The acquisition event follows the reorder of its frame
      if (events_frame_valid && events_acquired != '0) begin
        acq_valid_q <= 1'b1;
      end

      if (result_perm_reorder_merged) begin
        owed_q <= 1'b1;
      end

      // Start the series once the queue has had its say on the last reorder
      if (owed_q && !series_q && quiet_q == '0 && !result_perm_reorder_merged) begin
        owed_q   <= 1'b0;
        series_q <= 1'b1;
        report_q <= '0;
      end else if (report_fire) begin
        report_q <= report_q + 1'b1;
        if (report_last) begin
          series_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (events_frame_valid) begin
      acq_payload_q        <= '0;
      acq_payload_q[6:0]   <= events_acquired;
      acq_payload_q[14:8]  <= events_confirmed;
      acq_payload_q[22:16] <= events_snap.sites;
      acq_frame_q          <= events_frame_num;
    end
    if (raise_new) begin
      sent_snap_q <= events_snap;
    end else if (reorder_new) begin
      hold_snap_q <= events_snap;
    end else if (release_hold) begin
      sent_snap_q <= hold_snap_q;
    end
  end

  // Six sites a report
  always_comb begin
    int unsigned first;
    first          = ReportSites * 32'(report_q);
    report_payload = '0;
    for (int unsigned j = 0; j < ReportSites; j++) begin
      if (first + j < 32'(sent_snap_q.sites)) begin
        report_payload[3*j+2]  = sent_snap_q.entry[IonIdxW'(first+j)].conf;
        report_payload[3*j+:2] = sent_snap_q.entry[IonIdxW'(first+j)].species;
      end
    end
    report_payload[21:18] = report_q;
    report_last           = (first + ReportSites >= 32'(sent_snap_q.sites));
    report_payload[22]    = report_last;
  end

  assign report_fire                  = series_q && perm_result_report_ready;

  assign perm_result_event_valid      = event_valid_q;
  assign perm_result_event            = event_q;
  assign perm_result_report_valid     = series_q;
  assign perm_result_report.kind      = EvOrderReport;
  assign perm_result_report.merged    = '0;
  assign perm_result_report.payload   = report_payload;
  assign perm_result_report.frame_num = sent_frame_q;

endmodule
