// Result event queue

module pxt_result_events
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              writer_events_valid,
    input pxt_event_t                        writer_events_event,
    input logic                              track_result_event_valid,
    input pxt_event_t                        track_result_event,
    input logic                              ingest_result_err_valid,
    input pxt_err_e                          ingest_result_err_code,
    input logic              [FrameNumW-1:0] ingest_result_err_frame,
    input logic                              perm_result_event_valid,
    input pxt_event_t                        perm_result_event,
    input logic                              perm_result_report_valid,
    input pxt_event_t                        perm_result_report,
    input logic                              state_result_report_valid,
    input pxt_state_report_t                 state_result_report,

    output logic                m_axis_res_tvalid,
    input  logic                m_axis_res_tready,
    output logic [ResDataW-1:0] m_axis_res_tdata,
    output logic                m_axis_res_tlast,

    output logic result_count_event_dropped,
    output logic result_count_state_dropped,
    output logic perm_result_report_ready,
    output logic result_perm_reorder_merged
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned NumSources = 4;
  localparam int unsigned MaxPush = QueueDepth;
  localparam int unsigned PushCntW = $clog2(MaxPush + 1);
  localparam int unsigned NumPending = 6;
  localparam int unsigned PendIdxW = $clog2(NumPending);
  localparam int unsigned PendCntW = $clog2(NumPending + 1);
  localparam logic [EvMergeW-1:0] MergeMax = '1;

  // Queue
  pxt_event_t        [QueueDepth-1:0]               queue_q;
  logic              [ QueuePtrW-1:0]               wr_ptr_q;
  logic              [ QueuePtrW-1:0]               rd_ptr_q;
  logic              [ QueueCntW-1:0]               count_q;
  logic              [ QueueCntW-1:0]               count_d;
  logic                                             valid_q;
  logic                                             pop;

  // Pending registers, one per state-changing kind, and their age order
  logic              [NumPending-1:0]               pend_busy_q;
  logic              [NumPending-1:0]               pend_busy_d;
  pxt_event_t        [NumPending-1:0]               pend_q;
  pxt_event_t        [NumPending-1:0]               pend_d;
  logic              [NumPending-1:0][PendIdxW-1:0] order_q;
  logic              [NumPending-1:0][PendIdxW-1:0] order_d;
  logic              [  PendCntW-1:0]               order_cnt_q;
  logic              [  PendCntW-1:0]               order_cnt_d;

  // Raised in the previous cycle, oldest source first
  logic              [NumSources-1:0]               raise_valid;
  pxt_event_t        [NumSources-1:0]               raise_event;
  logic              [NumSources-1:0]               raise_pend;
  pxt_event_t        [   MaxPush-1:0]               push_event;
  logic              [  PushCntW-1:0]               push_cnt;
  logic                                             pend_any;
  logic                                             drain;
  logic              [  PendIdxW-1:0]               drain_idx;
  logic                                             dropped;
  logic                                             dropped_q;
  logic                                             report_ok;
  logic                                             merged_q;

  // State report series, raised in the previous cycle
  logic                                             series_valid_q;
  pxt_state_report_t                                series_q;
  logic                                             series_take;
  logic                                             series_dropped;
  logic                                             series_dropped_q;

  // Pending register of each state-changing kind. Frame done, order and
  // state reports never take one, so they share the motion index.
  function automatic logic [PendIdxW-1:0] pend_index(pxt_event_e kind);
    logic [PendIdxW-1:0] index;
    unique case (kind)
      EvOrderAcquired: index = PendIdxW'(0);
      EvReorder:       index = PendIdxW'(1);
      EvIonLost:       index = PendIdxW'(2);
      EvError:         index = PendIdxW'(3);
      EvRotation:      index = PendIdxW'(5);
      default:         index = PendIdxW'(4);
    endcase
    return index;
  endfunction

  // Register the sources: writer, track table, ingest, permutation search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_valid <= '0;
      raise_event <= '0;
    end else begin
      raise_valid <= {
        perm_result_event_valid,
        ingest_result_err_valid,
        track_result_event_valid,
        writer_events_valid
      };
      // A reorder held by the search keeps the count it collected there
      if (perm_result_event_valid) begin
        raise_event[3] <= perm_result_event;
      end
      if (writer_events_valid) begin
        raise_event[0] <= writer_events_event;
      end
      if (track_result_event_valid) begin
        raise_event[1]        <= track_result_event;
        raise_event[1].merged <= '0;
      end
      if (ingest_result_err_valid) begin
        raise_event[2].kind      <= EvError;
        raise_event[2].merged    <= '0;
        raise_event[2].payload   <= EvPayloadW'(ingest_result_err_code);
        raise_event[2].frame_num <= ingest_result_err_frame;
      end
    end
  end

  // Register the state report series
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      series_valid_q <= 1'b0;
      series_q       <= '0;
    end else begin
      series_valid_q <= state_result_report_valid;
      if (state_result_report_valid) begin
        series_q <= state_result_report;
      end
    end
  end

  assign pend_any  = |pend_busy_q;
  assign drain     = pend_any && (count_q != QueueCntW'(QueueDepth));
  assign drain_idx = order_q[0];
  assign pop       = valid_q && m_axis_res_tready;

  // Route each new event to the queue, a pending register or the floor
  always_comb begin
    logic blocked;
    blocked    = pend_any;
    push_cnt   = '0;
    push_event = '0;
    raise_pend = '0;
    dropped    = 1'b0;
    for (int unsigned i = 0; i < NumSources; i++) begin
      if (raise_valid[i]) begin
        if (blocked || (32'(count_q) + 32'(push_cnt) == QueueDepth)) begin
          if (raise_event[i].kind == EvFrameDone) begin
            dropped = 1'b1;
          end else begin
            raise_pend[i] = 1'b1;
            blocked       = 1'b1;
          end
        end else begin
          push_event[push_cnt] = raise_event[i];
          push_cnt             = push_cnt + 1'b1;
        end
      end
    end

    // A state report series goes in whole behind the other events, or is
    // dropped whole; it never takes a pending register
    series_take = series_valid_q && !blocked &&
        (32'(count_q) + 32'(push_cnt) + 32'(series_q.beats) <= QueueDepth);
    series_dropped = series_valid_q && !series_take;
    if (series_take) begin
      for (int unsigned b = 0; b < StateMaxEvents; b++) begin
        if (b < 32'(series_q.beats)) begin
          push_event[32'(push_cnt)+b].kind      = EvStateReport;
          push_event[32'(push_cnt)+b].merged    = '0;
          push_event[32'(push_cnt)+b].payload   = series_q.payload[b];
          push_event[32'(push_cnt)+b].frame_num = series_q.frame_num;
        end
      end
      push_cnt = push_cnt + PushCntW'(series_q.beats);
    end

    // An order report goes straight into the queue behind every earlier
    // event, or waits in the search; it never takes a pending register
    report_ok = !blocked && (32'(count_q) + 32'(push_cnt) < QueueDepth);
    if (report_ok && perm_result_report_valid) begin
      push_event[push_cnt] = perm_result_report;
      push_cnt             = push_cnt + 1'b1;
    end

    // Move the oldest pending register in while there is room
    if (drain) begin
      for (int unsigned p = 0; p < NumPending; p++) begin
        if (32'(drain_idx) == p) begin
          push_event[0] = pend_q[p];
        end
      end
      push_cnt = PushCntW'(1);
    end
  end

  // Update the pending registers and their order
  always_comb begin
    logic [PendIdxW-1:0] kind_idx;
    pend_busy_d = pend_busy_q;
    pend_d      = pend_q;
    order_d     = order_q;
    order_cnt_d = order_cnt_q;

    if (drain) begin
      for (int unsigned p = 0; p < NumPending; p++) begin
        if (32'(drain_idx) == p) begin
          pend_busy_d[p] = 1'b0;
        end
      end
      for (int unsigned k = 0; k + 1 < NumPending; k++) begin
        order_d[k] = order_q[k+1];
      end
      order_cnt_d = order_cnt_q - 1'b1;
    end

    for (int unsigned i = 0; i < NumSources; i++) begin
      kind_idx = pend_index(raise_event[i].kind);
      for (int unsigned p = 0; p < NumPending; p++) begin
        if (raise_pend[i] && 32'(kind_idx) == p) begin
          if (!pend_busy_d[p]) begin
            pend_busy_d[p] = 1'b1;
            pend_d[p] = raise_event[i];
            pend_d[p].merged = (raise_event[i].merged == '0) ? EvMergeW'(1) : raise_event[i].merged;
            for (int unsigned k = 0; k < NumPending; k++) begin
              if (32'(order_cnt_d) == k) begin
                order_d[k] = PendIdxW'(p);
              end
            end
            order_cnt_d = order_cnt_d + 1'b1;
          end else begin
            // A merged rotation event keeps every outcome it collected, so a
            // loss followed by a lock still shows the loss
            if (raise_event[i].kind == EvRotation) begin
              pend_d[p].payload = pend_d[p].payload | raise_event[i].payload;
            end else begin
              pend_d[p].payload = raise_event[i].payload;
            end
            pend_d[p].frame_num = raise_event[i].frame_num;
            if (pend_d[p].merged != MergeMax) begin
              pend_d[p].merged = pend_d[p].merged + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_busy_q <= '0;
      pend_q      <= '0;
      order_q     <= '0;
      order_cnt_q <= '0;
    end else begin
      pend_busy_q <= pend_busy_d;
      pend_q      <= pend_d;
      order_q     <= order_d;
      order_cnt_q <= order_cnt_d;
    end
  end

  // Queue pointers and count
  assign count_d = count_q + QueueCntW'(push_cnt) - QueueCntW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
      valid_q   <= 1'b0;
      dropped_q <= 1'b0;
      merged_q  <= 1'b0;
    end else begin
      wr_ptr_q  <= wr_ptr_q + QueuePtrW'(push_cnt);
      rd_ptr_q  <= rd_ptr_q + QueuePtrW'(pop);
      count_q   <= count_d;
      valid_q   <= (count_d != '0);
      dropped_q <= dropped;
      merged_q  <= raise_pend[3] && (raise_event[3].kind == EvReorder);
    end
  end

  // Count a dropped series in the cycle after, as a dropped frame done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      series_dropped_q <= 1'b0;
    end else begin
      series_dropped_q <= series_dropped;
    end
  end

  // Write the pushed entries from the write pointer on
  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    logic [QueuePtrW-1:0] offset;
    assign offset = QueuePtrW'(e) - wr_ptr_q;

    always_ff @(posedge clk) begin
      for (int unsigned j = 0; j < MaxPush; j++) begin
        if (32'(offset) == j && j < 32'(push_cnt)) begin
          queue_q[e] <= push_event[j];
        end
      end
    end
  end

  assign m_axis_res_tvalid          = valid_q;
  assign m_axis_res_tdata           = queue_q[rd_ptr_q];
  assign m_axis_res_tlast           = 1'b1;
  assign result_count_event_dropped = dropped_q;
  assign result_count_state_dropped = series_dropped_q;
  assign perm_result_report_ready   = report_ok;
  assign result_perm_reorder_merged = merged_q;

endmodule
