// Result writer formal properties

module pxt_result_writer_prop
  import pxt_pkg::*;
#(
    localparam int unsigned BufCntW = 8,
    localparam int unsigned BurstW  = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        state_result_rec_valid,
    input logic                                        state_result_rec_ready,
    // Only the last flag and the frame number are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_rec_word_t                               state_result_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [SlotIdxW-1:0]                regs_result_ring_slots,
    input logic                                        regs_result_ring_clear,
    input logic          [SlotIdxW-1:0]                result_regs_ring_head,
    input logic                                        m_axi_awvalid,
    input logic                                        m_axi_awready,
    // Only the offset in the slot is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [AxiAddrW-1:0]                m_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ AxiLenW-1:0]                m_axi_awlen,
    input logic                                        m_axi_wvalid,
    input logic                                        m_axi_wready,
    input logic                                        m_axi_wlast,
    input logic                                        m_axi_bvalid,
    input logic                                        m_axi_bready,
    input logic          [         1:0]                m_axi_bresp,
    input logic                                        writer_events_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_event_t                                  writer_events_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        result_count_record_written,
    input logic                                        result_count_record_overflow,
    input logic                                        result_count_write_error,
    // Internal state for the lemmas
    input logic                                        in_buf,
    input logic                                        rd_buf,
    input logic          [         1:0]                buf_busy,
    input logic          [         1:0]                buf_done,
    input logic          [         1:0][  BufCntW-1:0] buf_words,
    input logic          [         1:0][FrameNumW-1:0] buf_frame,
    input logic                                        rec_active,
    input logic                                        rec_drop,
    input logic                                        rec_error,
    input logic          [  BurstW-1:0]                aw_burst,
    input logic          [  BurstW-1:0]                b_count,
    input logic                                        aw_pending,
    input logic                                        rec_retire,
    input logic          [ BufCntW-1:0]                w_limit,
    input logic          [ BufCntW-1:0]                w_idx,
    input logic                                        w_inflight,
    input logic                                        w_last_s1,
    input logic          [         2:0]                w_fifo_count,
    input logic          [         1:0]                w_fifo_rd_ptr,
    input logic          [         1:0]                w_fifo_wr_ptr,
    input logic          [         3:0]                w_fifo_last
);

  localparam int unsigned MaxWords = RecHeaderWords + RecRotWords +
                                     (RecEntryWords + RecMotionWords) * MaxIons;
  localparam int unsigned WordCntW = $clog2(MaxWords + 1);
  localparam int unsigned OpenW = BurstW + 1;
  localparam int unsigned RecCntW = 2;
  localparam int unsigned SlotBytesW = $clog2(SlotStrideBytes);

  logic                 armed_q;
  logic                 rec_first;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 outcome;
  logic                 take;
  // The solver drives the pick
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                 pick;
  /* verilator lint_on UNDRIVEN */
  logic [ WordCntW-1:0] words_q;
  logic [  RecCntW-1:0] records_q;
  logic [    OpenW-1:0] aw_open_q;
  logic [    OpenW-1:0] w_open_q;
  logic [   BurstW-1:0] aw_sent_q;
  logic [ WordCntW-1:0] w_sent_q;
  logic [   BurstW-1:0] w_bursts_q;
  logic [ WordCntW-1:0] rec_words;
  logic                 rec_done;
  logic [         31:0] aw_left;
  logic [         31:0] w_burst_idx;
  logic                 response_seen_q;
  logic                 error_seen_q;
  logic [ SlotIdxW-1:0] head_q;
  logic [ SlotIdxW-1:0] head_next;
  logic [ SlotIdxW-1:0] slots_q;
  logic                 clear_q;
  logic                 token_q;
  logic [  RecCntW-1:0] token_ahead_q;
  logic [FrameNumW-1:0] token_frame_q;
  logic                 drop_gone;
  logic                 token_buf;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rec_first = state_result_rec_valid && state_result_rec_ready && words_q == '0;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign take = rec_first && pick && !token_q;

  // One outcome a record: an event, or a discard at the start
  assign outcome = writer_events_valid ||
      (result_count_record_overflow && !result_count_write_error);

  // Burst k of a record holds words 16k to 16k + 15, the last one fewer
  assign rec_words = WordCntW'(buf_words[rd_buf]);
  assign rec_done = buf_done[rd_buf];
  assign aw_left = 32'(rec_words) - 32'(aw_sent_q) * MaxBurstBeats;
  assign w_burst_idx = 32'(w_sent_q) / MaxBurstBeats;

  function automatic logic burst_end(logic [WordCntW-1:0] word, logic [WordCntW-1:0] words,
                                     logic done);
    return (32'(word) % MaxBurstBeats == MaxBurstBeats - 1) || (done && 32'(word) + 1 == 32'(words));
  endfunction

  assign head_next = (32'(head_q) + 1 == 32'(regs_result_ring_slots)) ? '0 : head_q + 1'b1;

  // Count words, records, bursts and responses, follow one record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q         <= 1'b0;
      words_q         <= '0;
      records_q       <= '0;
      aw_open_q       <= '0;
      w_open_q        <= '0;
      aw_sent_q       <= '0;
      w_sent_q        <= '0;
      w_bursts_q      <= '0;
      response_seen_q <= 1'b0;
      error_seen_q    <= 1'b0;
      head_q          <= '0;
      slots_q         <= '0;
      clear_q         <= 1'b0;
      token_q         <= 1'b0;
      token_ahead_q   <= '0;
      token_frame_q   <= '0;
    end else begin
      armed_q <= 1'b1;
      if (state_result_rec_valid && state_result_rec_ready) begin
        words_q <= state_result_rec.last ? '0 : words_q + 1'b1;
      end
      records_q <= records_q + RecCntW'(rec_first) - RecCntW'(outcome);
      aw_open_q <= aw_open_q + OpenW'(aw_fire) - OpenW'(b_fire);
      w_open_q  <= w_open_q + OpenW'(w_fire && m_axi_wlast) - OpenW'(b_fire);
      if (rec_retire) begin
        aw_sent_q  <= '0;
        w_sent_q   <= '0;
        w_bursts_q <= '0;
      end else begin
        aw_sent_q  <= aw_sent_q + BurstW'(aw_fire);
        w_sent_q   <= w_sent_q + WordCntW'(w_fire);
        w_bursts_q <= w_bursts_q + BurstW'(w_fire && m_axi_wlast);
      end
      if (result_count_record_written || result_count_write_error) begin
        response_seen_q <= b_fire;
        error_seen_q    <= b_fire && m_axi_bresp != 2'b00;
      end else if (b_fire) begin
        response_seen_q <= 1'b1;
        error_seen_q    <= error_seen_q || m_axi_bresp != 2'b00;
      end
      head_q  <= result_regs_ring_head;
      slots_q <= regs_result_ring_slots;
      clear_q <= regs_result_ring_clear;
      if (take) begin
        token_q       <= 1'b1;
        token_ahead_q <= records_q - RecCntW'(outcome);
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

  // Environment: record length, a fixed ring size, and a response only
  // after both the address and the last beat of its burst
  always_comb begin
    if (rst_n) begin
      assume (!state_result_rec_valid || state_result_rec.last || 32'(words_q) + 1 < MaxWords);
      assume (regs_result_ring_slots >= SlotIdxW'(2));
      assume (!armed_q || regs_result_ring_slots == slots_q);
      assume (!m_axi_bvalid || (aw_open_q != '0 && w_open_q != '0));
    end
  end

  // Reach a published record, a failed one and a discarded one
  always_comb begin
    if (rst_n) begin
      cover (result_count_record_written && result_regs_ring_head == '0);
      cover (result_count_write_error);
      cover (outcome && !writer_events_valid);
      cover (token_q && outcome && token_ahead_q != '0);
      cover (w_fire && m_axi_wlast && m_axi_awvalid && !m_axi_awready &&
             32'(w_bursts_q) == 32'(aw_sent_q));
      cover (w_fire && aw_fire && w_burst_idx == 32'(aw_sent_q));
      cover (w_fire && w_burst_idx < 32'(aw_sent_q));
    end
  end

  // Place of the tracked record among the staging buffers
  assign drop_gone = rec_active && rec_drop && !result_count_record_overflow;
  assign token_buf = rd_buf ^ token_ahead_q[0] ^ writer_events_valid ^ drop_gone;

  // Lemmas that make the properties inductive
  always_comb begin
    if (rst_n) begin
      assert (32'(words_q) < MaxWords);
      assert (buf_done[in_buf] ? words_q == '0 : BufCntW'(words_q) == buf_words[in_buf]);
      for (int unsigned b = 0; b < 2; b++) begin
        assert (!buf_done[b] || buf_busy[b]);
        assert (buf_busy[b] == (buf_words[b] != '0));
        assert (32'(buf_words[b]) <= MaxWords);
      end
      assert (in_buf == rd_buf || (buf_busy[rd_buf] && buf_done[rd_buf] && !buf_done[in_buf]));
      assert (in_buf != rd_buf || !buf_done[rd_buf] || buf_done[!rd_buf]);
      assert (in_buf != rd_buf || !buf_busy[!rd_buf] || (buf_done[0] && buf_done[1]));
      assert (!rec_active || buf_busy[rd_buf]);
      assert (rec_active || (aw_burst == '0 && b_count == '0 && !aw_pending && !rec_error));
      assert (!rec_drop || (rec_active && aw_burst == '0 && b_count == '0 && !aw_pending &&
                            !rec_error));
      assert (aw_burst == '0 || 32'(aw_burst - 1'b1) * MaxBurstBeats < 32'(buf_words[rd_buf]));
      assert (32'(b_count) + 32'(aw_pending) <= 32'(aw_burst));
      assert (aw_open_q == OpenW'(aw_burst) - OpenW'(b_count) - OpenW'(aw_pending));
      assert (!rec_error || b_count != '0);
      assert (result_count_record_written || result_count_write_error ||
              (error_seen_q == rec_error && response_seen_q == (b_count != '0)));
      assert (!(writer_events_valid && result_count_record_overflow && !result_count_write_error));
      assert (records_q == RecCntW'(buf_busy[0]) + RecCntW'(buf_busy[1]) +
              RecCntW'(writer_events_valid) - RecCntW'(drop_gone));
      assert (!token_q || (token_ahead_q == '0 && writer_events_valid) ||
              (buf_busy[token_buf] && buf_frame[token_buf] == token_frame_q));
    end
  end

  // Lemmas of the data channel: words released with each loaded address,
  // read in order into the output FIFO with their last flags
  always_comb begin
    if (rst_n) begin
      assert (aw_sent_q == aw_burst - BurstW'(aw_pending));
      assert (32'(aw_burst) * MaxBurstBeats <= 32'(rec_words) || rec_done);
      assert (((!rec_active || rec_drop) && w_limit == '0) ||
              32'(w_limit) == ((32'(aw_burst) * MaxBurstBeats < 32'(rec_words)) ?
                               32'(aw_burst) * MaxBurstBeats : 32'(rec_words)));
      assert ((rec_active && !rec_drop) ||
              (w_idx == '0 && w_fifo_count == '0 && !w_inflight && w_sent_q == '0 &&
               w_bursts_q == '0));
      assert (32'(w_idx) <= 32'(w_limit));
      assert (32'(w_idx) == 32'(w_sent_q) + 32'(w_fifo_count) + 32'(w_inflight));
      assert (32'(w_fifo_count) + 32'(w_inflight) <= 4);
      assert (m_axi_wvalid == (w_fifo_count != '0));
      assert (w_fifo_wr_ptr == w_fifo_rd_ptr + 2'(w_fifo_count));
      for (int unsigned i = 0; i < 4; i++) begin
        assert (32'(i) >= 32'(w_fifo_count) ||
                w_fifo_last[w_fifo_rd_ptr + 2'(i)] ==
                burst_end(w_sent_q + WordCntW'(i), rec_words, rec_done));
      end
      assert (!w_inflight ||
              w_last_s1 == burst_end(w_sent_q + WordCntW'(w_fifo_count), rec_words, rec_done));
      assert (32'(w_bursts_q) == w_burst_idx + 32'(rec_done && w_sent_q == rec_words &&
                                                   32'(rec_words) % MaxBurstBeats != 0));
      assert (w_open_q == OpenW'(w_bursts_q) - OpenW'(b_count));
      assert (32'(b_count) <= 32'(w_bursts_q));
    end
  end

  // AXI4 write order: the bursts of a record in address order, 16 beats but
  // the last, and the beats of each burst in order with WLAST on the last.
  // The data may go before, with or after the address handshake, but the
  // data of a burst is never offered before its address is valid.
  always_comb begin
    if (rst_n) begin
      assert (!m_axi_awvalid || 32'(m_axi_awaddr[SlotBytesW-1:0]) ==
              32'(aw_sent_q) * MaxBurstBeats * AxiDataW / 8);
      assert (!m_axi_awvalid || (32'(aw_sent_q) * MaxBurstBeats < 32'(rec_words) &&
              (m_axi_awlen == AxiLenW'(MaxBurstBeats - 1) ? aw_left >= MaxBurstBeats :
               rec_done && aw_left == 32'(m_axi_awlen) + 1)));
      assert (!m_axi_wvalid || 32'(w_sent_q) < 32'(rec_words));
      assert (!m_axi_wvalid || m_axi_wlast == burst_end(w_sent_q, rec_words, rec_done));
      assert (!m_axi_wvalid || w_burst_idx < 32'(aw_sent_q) + 32'(m_axi_awvalid));
      assert (!(rec_retire && !rec_drop) || (w_sent_q == rec_words && !m_axi_wvalid));
      assert (!rec_drop || (!m_axi_awvalid && !m_axi_wvalid));
    end
  end

  // Head, publication and record order
  always_comb begin
    if (rst_n) begin
      assert (!clear_q || result_regs_ring_head == '0);
      assert (clear_q || result_regs_ring_head == head_q || result_regs_ring_head == head_next);
      assert (clear_q || result_regs_ring_head == head_q ||
              (aw_open_q == '0 && response_seen_q && !error_seen_q));
      assert (clear_q || result_count_record_written == (result_regs_ring_head != head_q));
      assert (!token_q || token_ahead_q < records_q);
      assert (!(token_q && outcome && token_ahead_q == '0 && writer_events_valid) ||
              writer_events_event.frame_num == token_frame_q);
    end
  end

endmodule

bind pxt_result_writer pxt_result_writer_prop u_pxt_result_writer_prop (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .state_result_rec_valid      (state_result_rec_valid),
    .state_result_rec_ready      (state_result_rec_ready),
    .state_result_rec            (state_result_rec),
    .regs_result_ring_slots      (regs_result_ring_slots),
    .regs_result_ring_clear      (regs_result_ring_clear),
    .result_regs_ring_head       (result_regs_ring_head),
    .m_axi_awvalid               (m_axi_awvalid),
    .m_axi_awready               (m_axi_awready),
    .m_axi_awaddr                (m_axi_awaddr),
    .m_axi_awlen                 (m_axi_awlen),
    .m_axi_wvalid                (m_axi_wvalid),
    .m_axi_wready                (m_axi_wready),
    .m_axi_wlast                 (m_axi_wlast),
    .m_axi_bvalid                (m_axi_bvalid),
    .m_axi_bready                (m_axi_bready),
    .m_axi_bresp                 (m_axi_bresp),
    .writer_events_valid         (writer_events_valid),
    .writer_events_event         (writer_events_event),
    .result_count_record_written (result_count_record_written),
    .result_count_record_overflow(result_count_record_overflow),
    .result_count_write_error    (result_count_write_error),
    .in_buf                      (in_buf_q),
    .rd_buf                      (rd_buf_q),
    .buf_busy                    (buf_busy_q),
    .buf_done                    (buf_done_q),
    .buf_words                   (buf_words_q),
    .buf_frame                   (buf_frame_q),
    .rec_active                  (rec_active_q),
    .rec_drop                    (rec_drop_q),
    .rec_error                   (rec_error_q),
    .aw_burst                    (aw_burst_q),
    .b_count                     (b_count_q),
    .aw_pending                  (awvalid_q),
    .rec_retire                  (rec_retire),
    .w_limit                     (w_limit_q),
    .w_idx                       (w_idx_q),
    .w_inflight                  (w_inflight_q),
    .w_last_s1                   (w_last_s1),
    .w_fifo_count                (w_fifo_count),
    .w_fifo_rd_ptr               (u_w_fifo.rd_ptr_q),
    .w_fifo_wr_ptr               (u_w_fifo.wr_ptr_q),
    .w_fifo_last                 ({
      u_w_fifo.g_flops.mem[3][$bits(w_beat_t)-1],
      u_w_fifo.g_flops.mem[2][$bits(w_beat_t)-1],
      u_w_fifo.g_flops.mem[1][$bits(w_beat_t)-1],
      u_w_fifo.g_flops.mem[0][$bits(w_beat_t)-1]
    })
);
