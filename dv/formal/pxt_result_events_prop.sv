// Result event queue formal properties

module pxt_result_events_prop
  import pxt_pkg::*;
#(
    localparam int unsigned NumSources = 4,
    localparam int unsigned NumPending = 6,
    localparam int unsigned QueueDepth = 8,
    localparam int unsigned PendIdxW   = $clog2(NumPending),
    localparam int unsigned QueueCntW  = $clog2(QueueDepth + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                writer_events_valid,
    input pxt_event_e                          writer_events_kind,
    input logic                                track_result_event_valid,
    input pxt_event_e                          track_result_event_kind,
    input logic                                perm_result_event_valid,
    input pxt_event_e                          perm_result_event_kind,
    input logic                                perm_result_report_valid,
    input pxt_event_e                          perm_result_report_kind,
    input logic                                perm_result_report_ready,
    input logic                                state_result_report_valid,
    input logic       [       StateBeatsW-1:0] state_result_report_beats,
    input logic                                m_axis_res_tvalid,
    input logic                                m_axis_res_tready,
    input logic       [          ResDataW-1:0] m_axis_res_tdata,
    // Internal state
    input logic       [        NumSources-1:0] raise_valid,
    input pxt_event_t [        NumSources-1:0] raise_event,
    input logic       [        NumSources-1:0] raise_pend,
    input logic       [        NumPending-1:0] pend_busy,
    input logic                                drain,
    input logic       [          PendIdxW-1:0] drain_idx,
    input logic       [         QueueCntW-1:0] count,
    input pxt_event_t [        QueueDepth-1:0] queue,
    input logic       [$clog2(QueueDepth)-1:0] rd_ptr,
    input pxt_event_t [        NumPending-1:0] pend,
    input logic                                series_take,
    input logic       [       StateBeatsW-1:0] series_beats
);

  localparam int unsigned KindW = $bits(pxt_event_e);

  // Kinds a source may raise, and the pending register of each
  function automatic logic raisable(pxt_event_e kind);
    return kind inside {EvFrameDone, EvOrderAcquired, EvReorder, EvIonLost, EvError, EvMotion,
                        EvRotation};
  endfunction

  function automatic logic [PendIdxW-1:0] pend_of(pxt_event_e kind);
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

  // The solver drives the pick
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                       pick;
  (* anyseq *)
  logic                       pick_report;
  (* anyseq *)
  logic       [          1:0] pick_source;
  /* verilator lint_on UNDRIVEN */
  logic                       chosen;
  logic                       chosen_report;
  logic       [          1:0] source;
  logic                       pop;
  logic                       take_event;
  logic                       take_report;
  logic       [QueueCntW-1:0] earlier;
  logic       [QueueCntW-1:0] raised;
  pxt_event_e                 picked_kind;
  pxt_event_e                 out_kind;
  logic                       token_q;
  logic                       token_pend_q;
  logic       [ PendIdxW-1:0] token_idx_q;
  logic       [QueueCntW-1:0] token_ahead_q;
  pxt_event_e                 token_kind_q;
  logic                       report_wait_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign pop = m_axis_res_tvalid && m_axis_res_tready;
  assign out_kind = pxt_event_e'(m_axis_res_tdata[ResDataW-1-:KindW]);

  // Register the free picks, because the front end gives every read of an
  // undriven signal a value of its own
  always_ff @(posedge clk) begin
    chosen        <= pick;
    chosen_report <= pick_report;
    source        <= pick_source;
  end

  // Count the events raised ahead of the picked one, and all of them
  assign earlier = QueueCntW'($countones(raise_valid & ((NumSources'(1) << source) - 1'b1)));
  assign raised = QueueCntW'($countones(raise_valid));
  assign picked_kind = raise_event[source].kind;

  assign take_event = !token_q && chosen && !chosen_report && raise_valid[source] &&
      picked_kind != EvFrameDone;
  assign take_report = !token_q && chosen && chosen_report && perm_result_report_valid &&
      perm_result_report_ready;

  // Follow one state-changing event or report through the pending
  // registers and the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q       <= 1'b0;
      token_pend_q  <= 1'b0;
      token_idx_q   <= '0;
      token_ahead_q <= '0;
      token_kind_q  <= EvFrameDone;
      report_wait_q <= 1'b0;
    end else begin
      report_wait_q <= perm_result_report_valid && !perm_result_report_ready;
      if (take_event) begin
        token_q       <= 1'b1;
        token_pend_q  <= raise_pend[source];
        token_idx_q   <= pend_of(picked_kind);
        token_ahead_q <= count + earlier - QueueCntW'(pop);
        token_kind_q  <= picked_kind;
      end else if (take_report) begin
        token_q <= 1'b1;
        token_pend_q <= 1'b0;
        token_ahead_q <= count + raised + (series_take ? QueueCntW'(series_beats) : '0) -
            QueueCntW'(pop);
        token_kind_q <= EvOrderReport;
      end else if (token_q && token_pend_q) begin
        if (drain && drain_idx == token_idx_q) begin
          token_pend_q  <= 1'b0;
          token_ahead_q <= count - QueueCntW'(pop);
        end
      end else if (token_q && pop) begin
        if (token_ahead_q == '0) begin
          token_q <= 1'b0;
        end else begin
          token_ahead_q <= token_ahead_q - 1'b1;
        end
      end
    end
  end

  // Environment: event kinds of the sources, reports held until taken
  always_comb begin
    if (rst_n) begin
      assume (!writer_events_valid || raisable(writer_events_kind));
      assume (!track_result_event_valid || raisable(track_result_event_kind));
      assume (!perm_result_event_valid || raisable(perm_result_event_kind));
      assume (perm_result_report_kind == EvOrderReport);
      assume (!report_wait_q || perm_result_report_valid);
      assume (!state_result_report_valid ||
              (state_result_report_beats != '0 && 32'(state_result_report_beats) <= StateMaxEvents));
    end
  end

  // Reach a pending event drained behind a full queue, and a held report
  always_comb begin
    if (rst_n) begin
      cover (token_q && token_pend_q && drain && drain_idx == token_idx_q && !m_axis_res_tready);
      cover (token_q && !token_pend_q && pop && token_ahead_q == '0 && token_kind_q == EvReorder);
      cover (report_wait_q && perm_result_report_ready && 32'(count) + 1 == QueueDepth);
      cover (take_report && series_take);
      cover (token_q && token_pend_q && token_kind_q == EvMotion && pend[token_idx_q].merged > 1 &&
             drain && drain_idx == token_idx_q);
      cover (token_q && token_pend_q && token_kind_q == EvRotation &&
             pend[token_idx_q].merged > 1 && pend_busy[2] && drain && drain_idx == token_idx_q);
    end
  end

  // Lemmas on the queue count and the place of the followed event
  always_comb begin
    if (rst_n) begin
      assert (32'(count) <= QueueDepth);
      assert (m_axis_res_tvalid == (count != '0));
      assert (!token_q || token_pend_q || queue[rd_ptr+($clog2(
          QueueDepth
      ))'(token_ahead_q)].kind == token_kind_q);
      assert (!token_q || !token_pend_q ||
              (pend[token_idx_q].kind == token_kind_q && token_idx_q == pend_of(token_kind_q)));
    end
  end

  // A state-changing event or a report is never dropped: it waits in its
  // pending register or in the queue, and leaves the queue in its turn
  always_comb begin
    if (rst_n) begin
      assert (!token_q || !token_pend_q || pend_busy[token_idx_q]);
      assert (!token_q || token_pend_q || token_ahead_q < count);
      assert (!(token_q && !token_pend_q && pop && token_ahead_q == '0) ||
              out_kind == token_kind_q);
      for (int unsigned i = 0; i < NumSources; i++) begin
        assert (!(raise_valid[i] && raise_pend[i]) || raise_event[i].kind != EvFrameDone);
      end
    end
  end

endmodule

bind pxt_result_events pxt_result_events_prop u_pxt_result_events_prop (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .writer_events_valid      (writer_events_valid),
    .writer_events_kind       (writer_events_event.kind),
    .track_result_event_valid (track_result_event_valid),
    .track_result_event_kind  (track_result_event.kind),
    .perm_result_event_valid  (perm_result_event_valid),
    .perm_result_event_kind   (perm_result_event.kind),
    .perm_result_report_valid (perm_result_report_valid),
    .perm_result_report_kind  (perm_result_report.kind),
    .perm_result_report_ready (perm_result_report_ready),
    .state_result_report_valid(state_result_report_valid),
    .state_result_report_beats(state_result_report.beats),
    .m_axis_res_tvalid        (m_axis_res_tvalid),
    .m_axis_res_tready        (m_axis_res_tready),
    .m_axis_res_tdata         (m_axis_res_tdata),
    .raise_valid              (raise_valid),
    .raise_event              (raise_event),
    .raise_pend               (raise_pend),
    .pend_busy                (pend_busy_q),
    .drain                    (drain),
    .drain_idx                (drain_idx),
    .count                    (count_q),
    .queue                    (queue_q),
    .rd_ptr                   (rd_ptr_q),
    .pend                     (pend_q),
    .series_take              (series_take),
    .series_beats             (series_q.beats)
);
