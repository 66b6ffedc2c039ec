// Result writer checker

module pxt_result_chk
  import pxt_pkg::*;
#(
    parameter int unsigned QueueDepth = 8
) (
    input logic                                         clk,
    // Assertions disable on rst_n and the bookkeeping resets on it
    /* verilator lint_off SYNCASYNCNET */
    input logic                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                         state_result_rec_valid,
    input logic                                         state_result_rec_ready,
    input pxt_rec_word_t                                state_result_rec,
    input logic                                         track_result_event_valid,
    input pxt_event_e                                   track_result_event_kind,
    input logic              [            SlotIdxW-1:0] regs_result_ring_slots,
    input logic                                         regs_result_ring_clear,
    input logic              [            SlotIdxW-1:0] result_regs_ring_head,
    input logic                                         m_axi_awvalid,
    input logic                                         m_axi_awready,
    input logic                                         m_axi_bvalid,
    input logic                                         m_axi_bready,
    input logic              [                     1:0] m_axi_bresp,
    input logic                                         m_axis_res_tvalid,
    input logic                                         m_axis_res_tready,
    input logic              [            ResDataW-1:0] m_axis_res_tdata,
    input logic                                         m_axis_res_tlast,
    input logic                                         result_count_record_written,
    input logic                                         result_count_record_overflow,
    input logic                                         result_count_write_error,
    input logic                                         perm_result_report_valid,
    input logic                                         perm_result_report_ready,
    input logic                                         state_result_report_valid,
    input logic              [         StateBeatsW-1:0] state_result_report_beats,
    input logic                                         result_count_state_dropped,
    input logic                                         series_valid,
    input pxt_state_report_t                            series,
    input logic                                         series_take,
    input logic                                         writer_events_valid,
    input logic              [           FrameNumW-1:0] writer_events_frame,
    input logic              [$clog2(QueueDepth+1)-1:0] event_queue_count,
    input logic              [                     3:0] event_raise_valid,
    input pxt_event_t        [                     3:0] event_raise,
    input logic              [                     3:0] event_raise_pend,
    input logic              [                     5:0] event_pend_busy,
    input logic                                         event_drain,
    input logic              [                     2:0] event_drain_idx
);

  localparam int unsigned RecWordsMax = RecHeaderWords + RecRotWords +
      (RecEntryWords + RecMotionWords) * MaxIons;
  localparam int unsigned NumPending = 6;
  localparam int unsigned FollowCntRawW = $clog2(2 * QueueDepth + 1);

  // Kinds that wait in a pending register, and the register of each
  function automatic logic pendable(pxt_event_e kind);
    return kind inside {EvOrderAcquired, EvReorder, EvIonLost, EvError, EvMotion, EvRotation};
  endfunction

  function automatic logic [2:0] pend_of(pxt_event_e kind);
    logic [2:0] index;
    unique case (kind)
      EvOrderAcquired: index = 3'd0;
      EvReorder:       index = 3'd1;
      EvIonLost:       index = 3'd2;
      EvError:         index = 3'd3;
      EvRotation:      index = 3'd5;
      default:         index = 3'd4;
    endcase
    return index;
  endfunction

  // Result stream
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_res_tvalid && !m_axis_res_tready |=> m_axis_res_tvalid && $stable(
      m_axis_res_tdata
  ))
  else $error("pxt_result_chk %m: result beat changed before tready");

  a_res_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid |-> m_axis_res_tlast)
  else $error("pxt_result_chk %m: result beat without tlast");

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_res_tvalid))
  else $error("pxt_result_chk %m: X on tvalid");

  a_res_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid |-> !$isunknown(
      m_axis_res_tdata
  ))
  else $error("pxt_result_chk %m: X on tdata");

  // Event queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(event_queue_count) <= QueueDepth)
  else $error("pxt_result_chk %m: event queue holds %0d", event_queue_count);

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_res_tvalid == (event_queue_count != 0))
  else $error("pxt_result_chk %m: tvalid does not match the queue");

  // Record stream from the state discriminator
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_result_rec_valid && !state_result_rec_ready |=>
      state_result_rec_valid && $stable(
      state_result_rec
  ))
  else $error("pxt_result_chk %m: record word changed before ready");

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_event_valid |->
      track_result_event_kind inside {EvOrderAcquired, EvReorder, EvIonLost, EvError, EvOrderReport,
                                      EvMotion, EvRotation})
  else $error("pxt_result_chk %m: track event of kind %0d", track_result_event_kind);

  int unsigned rec_words;
  int unsigned rec_ions;
  int unsigned outstanding;
  logic        error_seen;
  logic        response_seen;

  // Head moves by one slot, only after every response of the record was OKAY
  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_result_ring_clear
  ) && result_regs_ring_head != $past(
      result_regs_ring_head
  ) |-> 32'(result_regs_ring_head) == ((32'($past(
      result_regs_ring_head
  )) + 1 == 32'(regs_result_ring_slots)) ? 0 : 32'($past(
      result_regs_ring_head
  )) + 1))
  else $error("pxt_result_chk %m: head jumped to %0d", result_regs_ring_head);

  a_head_okay :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_result_ring_clear
  ) && result_regs_ring_head != $past(
      result_regs_ring_head
  ) |-> outstanding == 0 && !error_seen && response_seen)
  else $error("pxt_result_chk %m: head advanced with responses missing or not OKAY");

  a_head_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      regs_result_ring_clear
  ) |-> result_count_record_written == (result_regs_ring_head != $past(
      result_regs_ring_head
  )))
  else $error("pxt_result_chk %m: record count pulse without a head step, or the reverse");

  // ---- Formal properties (also proved in dv/formal/pxt_result_writer_prop.sv) ----

  logic                 rec_first;
  logic                 outcome;
  logic [          1:0] records_q;
  logic                 token_q;
  logic [          1:0] token_ahead_q;
  logic [FrameNumW-1:0] token_frame_q;

  // One outcome a record: an event, or a discard at the start
  assign rec_first = state_result_rec_valid && state_result_rec_ready && rec_words == 0;
  assign outcome   = writer_events_valid || (result_count_record_overflow && !result_count_write_error);

  a_head_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      regs_result_ring_clear
  ) |-> result_regs_ring_head == 0)
  else $error("pxt_result_chk %m: head %0d after a clear", result_regs_ring_head);

  // Follow one record in about two from its first word to its outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q     <= '0;
      token_q       <= 1'b0;
      token_ahead_q <= '0;
      token_frame_q <= '0;
    end else begin
      records_q <= records_q + 2'(rec_first) - 2'(outcome);
      if (rec_first && !token_q && $urandom_range(1) == 0) begin
        token_q       <= 1'b1;
        token_ahead_q <= records_q - 2'(outcome);
        token_frame_q <= state_result_rec.frame_num;
      end else if (token_q && outcome) begin
        if (token_ahead_q == '0) begin
          token_q <= 1'b0;
        end else begin
          token_ahead_q <= token_ahead_q - 1'b1;
        end
      end
    end
  end

  a_rec_inside :
  assert property (@(posedge clk) disable iff (!rst_n) token_q |-> token_ahead_q < records_q)
  else $error("pxt_result_chk %m: tracked record of frame %0d lost", token_frame_q);

  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_q && outcome && token_ahead_q == 0 && writer_events_valid |->
      writer_events_frame == token_frame_q)
  else
    $error(
        "pxt_result_chk %m: record outcome for frame %0d, expected frame %0d",
        writer_events_frame,
        token_frame_q
    );

  // ---- End of formal properties ----

  // State report series: at least one beat, taken whole when every beat
  // fits behind the other events of its cycle and no pending register is
  // occupied, otherwise dropped whole and counted in the next cycle
  logic [FollowCntRawW-1:0] series_room;

  assign series_room = FollowCntRawW'(event_queue_count) + FollowCntRawW'($countones(
      event_raise_valid
  )) + FollowCntRawW'(series.beats);

  a_series_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_result_report_valid |-> state_result_report_beats != '0)
  else $error("pxt_result_chk %m: state report of no beats");

  a_series_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      series_valid |-> series_take == (event_pend_busy == '0 && 32'(series_room) <= QueueDepth))
  else $error("pxt_result_chk %m: state report taken %0d against the queue rule", series_take);

  a_series_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> result_count_state_dropped == $past(
      series_valid && !series_take
  ))
  else $error("pxt_result_chk %m: state report drop count does not match the drops");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_words     <= 0;
      rec_ions      <= 0;
      outstanding   <= 0;
      error_seen    <= 1'b0;
      response_seen <= 1'b0;
    end else begin
      if (state_result_rec_valid && state_result_rec_ready) begin
        if (rec_words == 0 && !state_result_rec.header) begin
          $error("pxt_result_chk %m: record starts without the header flag");
        end
        if (rec_words + 1 > RecWordsMax) begin
          $error("pxt_result_chk %m: record longer than %0d words", RecWordsMax);
        end
        // Header, entries, motion words and the two rotation words
        if (rec_words == 0) begin
          rec_ions <= 32'(state_result_rec.data[39:32]);
        end
        if (state_result_rec.last && rec_words + 1 != RecHeaderWords + RecRotWords +
            (RecEntryWords + RecMotionWords) * (rec_words == 0 ? 32'(state_result_rec.data[39:32]) :
            rec_ions)) begin
          $error("pxt_result_chk %m: record of %0d ions ends after %0d words", rec_ions,
                 rec_words + 1);
        end
        rec_words <= state_result_rec.last ? 0 : rec_words + 1;
      end
      outstanding <= outstanding + 32'(m_axi_awvalid && m_axi_awready) -
                     32'(m_axi_bvalid && m_axi_bready);
      if (m_axi_bvalid && m_axi_bready) begin
        response_seen <= 1'b1;
        error_seen    <= error_seen || (m_axi_bresp != 2'b00);
      end else if (result_count_record_written || result_count_write_error) begin
        error_seen    <= 1'b0;
        response_seen <= 1'b0;
      end
    end
  end

  // Formal properties
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(writer_events_valid && result_count_record_overflow && !result_count_write_error))
  else $error("pxt_result_chk %m: record both published and discarded");

  for (genvar i = 0; i < 4; i++) begin : g_event_source
    logic       raise_pendable;
    logic [2:0] raise_pend_idx;
    logic [2:0] raise_pend_idx_q;

    assign raise_pendable = pendable(event_raise[i].kind);
    assign raise_pend_idx = pend_of(event_raise[i].kind);

    always_ff @(posedge clk) begin
      raise_pend_idx_q <= raise_pend_idx;
    end

    a_event_pend :
    assert property (@(posedge clk) disable iff (!rst_n)
        event_raise_valid[i] && event_raise_pend[i] |->
        raise_pendable ##1 event_pend_busy[raise_pend_idx_q])
    else $error("pxt_result_chk %m: state-changing event from source %0d lost", i);
  end

  for (genvar p = 0; p < NumPending; p++) begin : g_event_pend
    a_pend_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        event_pend_busy[p] && !(event_drain && event_drain_idx == 3'(p)) |=> event_pend_busy[p])
    else $error("pxt_result_chk %m: pending event %0d left without entering the queue", p);
  end

  a_drain_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_drain |-> 32'(event_queue_count) < QueueDepth)
  else $error("pxt_result_chk %m: pending event moved into a full queue");

  // Follow state-changing events and order reports through the queue. One
  // follower takes every event it can, and the others skip more and more of
  // them, so that events raised while the first is held are followed too.
  localparam int unsigned KindW = $bits(pxt_event_e);
  localparam int unsigned FollowCntW = $clog2(QueueDepth + 1);
  localparam int unsigned Followers = 4;

  logic       [           3:0] follow_eligible;
  logic       [FollowCntW-1:0] follow_raised;
  logic       [FollowCntW-1:0] series_pushed;
  logic                        res_pop;
  pxt_event_e                  res_kind;

  for (genvar i = 0; i < 4; i++) begin : g_follow_eligible
    assign follow_eligible[i] = event_raise_valid[i] && event_raise[i].kind != EvFrameDone;
  end

  assign follow_raised = FollowCntW'($countones(event_raise_valid));
  assign series_pushed = series_take ? FollowCntW'(series.beats) : '0;
  assign res_pop = m_axis_res_tvalid && m_axis_res_tready;
  assign res_kind = pxt_event_e'(m_axis_res_tdata[ResDataW-1-:KindW]);

  for (genvar f = 0; f < Followers; f++) begin : g_follow
    logic       [           1:0] draw_source_q;
    logic                        draw_report_q;
    logic       [           2:0] draw_skip_q;
    logic                        allowed;
    logic       [           1:0] source;
    logic                        take_event;
    logic                        take_report;
    logic       [FollowCntW-1:0] earlier;
    logic                        follow_q;
    logic                        pend_q;
    logic       [           2:0] idx_q;
    logic       [FollowCntW-1:0] ahead_q;
    pxt_event_e                  kind_q;

    // Draw a source, whether a report beside an event is taken, and a skip
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        draw_source_q <= '0;
        draw_report_q <= 1'b0;
        draw_skip_q   <= '0;
      end else begin
        draw_source_q <= 2'($urandom_range(3));
        draw_report_q <= 1'($urandom_range(1));
        draw_skip_q   <= 3'($urandom_range(7));
      end
    end

    // Prefer the drawn source, else the first with a state-changing event
    always_comb begin
      source = draw_source_q;
      if (!follow_eligible[draw_source_q]) begin
        for (int i = 3; i >= 0; i--) begin
          if (follow_eligible[i]) begin
            source = 2'(i);
          end
        end
      end
    end

    assign allowed = !follow_q && 32'(draw_skip_q) < (8 >> f);
    assign take_report = allowed && perm_result_report_valid && perm_result_report_ready &&
        (draw_report_q || follow_eligible == '0);
    assign take_event = allowed && follow_eligible != '0 && !take_report;
    assign earlier = FollowCntW'($countones(event_raise_valid & ((4'd1 << source) - 1'b1)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        follow_q <= 1'b0;
        pend_q   <= 1'b0;
        idx_q    <= '0;
        ahead_q  <= '0;
        kind_q   <= EvFrameDone;
      end else if (take_event) begin
        follow_q <= 1'b1;
        pend_q   <= event_raise_pend[source];
        idx_q    <= pend_of(event_raise[source].kind);
        ahead_q  <= event_queue_count + earlier - FollowCntW'(res_pop);
        kind_q   <= event_raise[source].kind;
      end else if (take_report) begin
        follow_q <= 1'b1;
        pend_q   <= 1'b0;
        ahead_q  <= event_queue_count + follow_raised + series_pushed - FollowCntW'(res_pop);
        kind_q   <= EvOrderReport;
      end else if (follow_q && pend_q) begin
        if (event_drain && event_drain_idx == idx_q) begin
          pend_q  <= 1'b0;
          ahead_q <= event_queue_count - FollowCntW'(res_pop);
        end
      end else if (follow_q && res_pop) begin
        if (ahead_q == '0) begin
          follow_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end

    a_follow_pend :
    assert property (@(posedge clk) disable iff (!rst_n) follow_q && pend_q |-> event_pend_busy[idx_q])
    else $error("pxt_result_chk %m: followed %s event left its pending register", kind_q.name());

    a_follow_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_q && !pend_q |-> ahead_q < event_queue_count)
    else $error("pxt_result_chk %m: followed %s event lost from the queue", kind_q.name());

    a_follow_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        follow_q && !pend_q && res_pop && ahead_q == '0 |-> res_kind == kind_q)
    else
      $error(
          "pxt_result_chk %m: %s event left in the turn of the followed %s event",
          res_kind.name(),
          kind_q.name()
      );
  end

  // Follow a taken series beat by beat: its events leave back to back, in
  // report order, with kind 6, no merge count and the offered payloads
  logic                                series_follow_q;
  logic              [ FollowCntW-1:0] series_ahead_q;
  logic              [StateBeatsW-1:0] series_next_q;
  pxt_state_report_t                   series_want_q;
  logic              [   ResDataW-1:0] series_beat;

  always_comb begin
    series_beat = '0;
    for (int unsigned b = 0; b < StateMaxEvents; b++) begin
      if (32'(series_next_q) == b) begin
        series_beat = {
          EvStateReport, EvMergeW'(0), series_want_q.payload[b], series_want_q.frame_num
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      series_follow_q <= 1'b0;
      series_ahead_q  <= '0;
      series_next_q   <= '0;
      series_want_q   <= '0;
    end else if (!series_follow_q && series_take) begin
      series_follow_q <= 1'b1;
      series_ahead_q  <= event_queue_count + follow_raised - FollowCntW'(res_pop);
      series_next_q   <= '0;
      series_want_q   <= series;
    end else if (series_follow_q && res_pop) begin
      if (series_ahead_q != '0) begin
        series_ahead_q <= series_ahead_q - 1'b1;
      end else if (32'(series_next_q) + 1 == 32'(series_want_q.beats)) begin
        series_follow_q <= 1'b0;
      end else begin
        series_next_q <= series_next_q + 1'b1;
      end
    end
  end

  a_series_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      series_follow_q |-> 32'(series_ahead_q) + 32'(series_want_q.beats) - 32'(series_next_q) <=
      32'(event_queue_count))
  else $error("pxt_result_chk %m: state report of frame %0d lost beats", series_want_q.frame_num);

  a_series_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      series_follow_q && res_pop && series_ahead_q == '0 |-> m_axis_res_tdata == series_beat)
  else
    $error(
        "pxt_result_chk %m: state report of frame %0d beat %0d left as %h",
        series_want_q.frame_num,
        series_next_q,
        $sampled(
            m_axis_res_tdata
        )
    );

endmodule
