// Result record writer

module pxt_result_writer
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         state_result_rec_valid,
    output logic                         state_result_rec_ready,
    // Records are delimited by last alone; the header flag is for the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_rec_word_t                state_result_rec,
    // The registers refuse a base that is not 2 KiB aligned
    input  logic          [AxiAddrW-1:0] regs_result_ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [SlotIdxW-1:0] regs_result_ring_slots,
    input  logic          [SlotIdxW-1:0] regs_result_ring_tail,
    input  logic                         regs_result_ring_clear,
    output logic          [SlotIdxW-1:0] result_regs_ring_head,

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

    output logic       writer_events_valid,
    output pxt_event_t writer_events_event,

    output logic result_count_record_written,
    output logic result_count_record_overflow,
    output logic result_count_write_error
);

  localparam int unsigned RecWordsMax = RecHeaderWords + RecRotWords +
      (RecEntryWords + RecMotionWords) * MaxIons;
  localparam int unsigned NumBufs = 2;
  localparam int unsigned StageDepth = NumBufs * RecWordsMax;
  localparam int unsigned StageAddrW = $clog2(StageDepth);
  localparam int unsigned WordIdxW = $clog2(RecWordsMax + 1);
  localparam int unsigned BeatW = $clog2(MaxBurstBeats);
  localparam int unsigned BurstIdxW = WordIdxW - BeatW;
  localparam int unsigned BurstBytesW = $clog2(MaxBurstBeats * AxiDataW / 8);
  localparam int unsigned SlotBytesW = $clog2(SlotStrideBytes);
  localparam int unsigned WFifoDepth = 4;
  localparam int unsigned WFifoCntW = $clog2(WFifoDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic                last;
    logic [AxiDataW-1:0] data;
  } w_beat_t;

  // Staging buffers, filled from the record path
  logic                                                in_buf_q;
  logic       [            NumBufs-1:0]                buf_busy_q;
  logic       [            NumBufs-1:0]                buf_done_q;
  logic       [            NumBufs-1:0][ WordIdxW-1:0] buf_words_q;
  logic       [            NumBufs-1:0][FrameNumW-1:0] buf_frame_q;
  logic                                                in_fire;
  logic       [         StageAddrW-1:0]                stage_wr_addr;

  // Record being written
  logic                                                rd_buf_q;
  logic                                                rec_active_q;
  logic                                                rec_drop_q;
  logic                                                rec_error_q;
  logic       [           SlotIdxW-1:0]                rec_slot_q;
  logic       [AxiAddrW-SlotBytesW-1:0]                rec_slot_addr_q;
  logic       [          BurstIdxW-1:0]                aw_burst_q;
  logic       [          BurstIdxW-1:0]                b_count_q;
  logic       [           WordIdxW-1:0]                w_limit_q;
  logic       [           WordIdxW-1:0]                w_idx_q;
  logic                                                rec_start;
  logic                                                rec_retire;
  logic                                                rec_failed;
  logic                                                ring_full;

  // Ring head
  logic       [           SlotIdxW-1:0]                head_q;
  logic       [           SlotIdxW-1:0]                head_inc;

  // Burst issue
  logic       [           WordIdxW-1:0]                cur_words;
  logic                                                cur_done;
  logic       [           WordIdxW-1:0]                burst_first;
  logic       [             WordIdxW:0]                burst_left;
  logic                                                burst_ready;
  logic                                                bursts_all;
  logic       [              BeatW-1:0]                burst_len;
  logic                                                aw_load;
  logic                                                aw_fire;
  logic                                                awvalid_q;
  logic       [           AxiAddrW-1:0]                awaddr_q;
  logic       [              BeatW-1:0]                awlen_q;

  // Write data
  logic                                                w_read;
  logic                                                w_read_last;
  logic                                                w_inflight_q;
  logic                                                w_last_s1;
  logic       [           AxiDataW-1:0]                stage_rd_data;
  logic       [         StageAddrW-1:0]                stage_rd_addr;
  // The read credit keeps the FIFO from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                w_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [          WFifoCntW-1:0]                w_fifo_count;
  w_beat_t                                             w_fifo_in;
  w_beat_t                                             w_fifo_out;

  // Responses and outcome
  logic                                                bready_q;
  logic                                                b_fire;
  logic                                                written_q;
  logic                                                overflow_q;
  logic                                                write_error_q;
  logic                                                event_valid_q;
  pxt_event_t                                          event_q;

  function automatic logic [StageAddrW-1:0] stage_addr(logic buf_sel, logic [WordIdxW-1:0] word);
    return buf_sel ? StageAddrW'(word) + StageAddrW'(RecWordsMax) : StageAddrW'(word);
  endfunction

  // Accept words while the fill buffer is not waiting to be written
  assign state_result_rec_ready = !buf_done_q[in_buf_q];
  assign in_fire = state_result_rec_valid && state_result_rec_ready;
  assign stage_wr_addr = stage_addr(in_buf_q, buf_words_q[in_buf_q]);

  // Test the ring against the tail as the record starts
  assign head_inc = (32'(head_q) + 32'd1 == 32'(regs_result_ring_slots)) ? '0 : head_q + 1'b1;
  assign ring_full = (head_inc == regs_result_ring_tail);
  assign rec_start = !rec_active_q && buf_busy_q[rd_buf_q];

  // Find the next burst of the record: 16 beats, or the tail of a finished record
  assign cur_words = buf_words_q[rd_buf_q];
  assign cur_done = buf_done_q[rd_buf_q];
  assign burst_first = {aw_burst_q, BeatW'(0)};
  assign burst_left = {1'b0, cur_words} - {1'b0, burst_first};
  assign bursts_all = cur_done && (burst_left[WordIdxW] || burst_left == '0);
  assign burst_ready = !burst_left[WordIdxW] &&
                       ((burst_left >= (WordIdxW + 1)'(MaxBurstBeats)) ||
                        (cur_done && burst_left != '0));
  assign burst_len   = (burst_left >= (WordIdxW + 1)'(MaxBurstBeats)) ?
                       BeatW'(MaxBurstBeats - 1) : BeatW'(burst_left - 1'b1);
  assign aw_load = rec_active_q && !rec_drop_q && burst_ready && (!awvalid_q || m_axi_awready);
  assign aw_fire = awvalid_q && m_axi_awready;

  // Read staged words of bursts whose address is loaded
  assign w_read = rec_active_q && !rec_drop_q && (w_idx_q != w_limit_q) &&
                  (32'(w_fifo_count) + 32'(w_inflight_q) < WFifoDepth);
  assign w_read_last = (w_idx_q[BeatW-1:0] == BeatW'(MaxBurstBeats - 1)) ||
                       (cur_done && (w_idx_q + 1'b1 == cur_words));
  assign stage_rd_addr = stage_addr(rd_buf_q, w_idx_q);

  // Retire in the cycle of the last response, so the outcome shows in the cycle after it.
  // A response needs both the address and the last beat of its burst, so counting
  // responses against loaded bursts holds whichever of the two goes first.
  assign b_fire = m_axi_bvalid && bready_q;
  assign rec_retire = rec_active_q && (rec_drop_q ? cur_done :
      (bursts_all && !awvalid_q && b_count_q + BurstIdxW'(b_fire) == aw_burst_q));
  assign rec_failed = rec_error_q || (b_fire && m_axi_bresp != RespOkay);

  // Fill side of the staging buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_buf_q <= 1'b0;
    end else if (in_fire && state_result_rec.last) begin
      in_buf_q <= !in_buf_q;
    end
  end

  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic fill;
    logic free;
    assign fill = in_fire && (in_buf_q == 1'(b));
    assign free = rec_retire && (rd_buf_q == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_busy_q[b]  <= 1'b0;
        buf_done_q[b]  <= 1'b0;
        buf_words_q[b] <= '0;
        buf_frame_q[b] <= '0;
      end else if (free) begin
        buf_busy_q[b]  <= 1'b0;
        buf_done_q[b]  <= 1'b0;
        buf_words_q[b] <= '0;
      end else if (fill) begin
        buf_busy_q[b]  <= 1'b1;
        buf_done_q[b]  <= state_result_rec.last;
        buf_words_q[b] <= buf_words_q[b] + 1'b1;
        if (!buf_busy_q[b]) begin
          buf_frame_q[b] <= state_result_rec.frame_num;
        end
      end
    end
  end

  pxt_ram_1r1w #(
      .Depth(StageDepth),
      .Width(AxiDataW)
  ) u_stage (
      .clk    (clk),
      .wr_en  (in_fire),
      .wr_addr(stage_wr_addr),
      .wr_data(state_result_rec.data),
      .rd_en  (w_read),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // Record state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_q        <= 1'b0;
      rec_active_q    <= 1'b0;
      rec_drop_q      <= 1'b0;
      rec_slot_q      <= '0;
      rec_slot_addr_q <= '0;
    end else if (rec_retire) begin
      rd_buf_q     <= !rd_buf_q;
      rec_active_q <= 1'b0;
      rec_drop_q   <= 1'b0;
    end else if (rec_start) begin
      rec_active_q <= 1'b1;
      rec_drop_q <= ring_full;
      rec_slot_q <= head_q;
      rec_slot_addr_q <= regs_result_ring_base[AxiAddrW-1:SlotBytesW] +
                         (AxiAddrW - SlotBytesW)'(head_q);
    end
  end

  // Count bursts issued, beats released and responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_burst_q  <= '0;
      b_count_q   <= '0;
      w_limit_q   <= '0;
      w_idx_q     <= '0;
      rec_error_q <= 1'b0;
    end else if (rec_retire) begin
      aw_burst_q  <= '0;
      b_count_q   <= '0;
      w_limit_q   <= '0;
      w_idx_q     <= '0;
      rec_error_q <= 1'b0;
    end else begin
      // Release the words of a burst with its address, not at the handshake,
      // because a subordinate may hold AWREADY low until it sees WVALID
      if (aw_load) begin
        aw_burst_q <= aw_burst_q + 1'b1;
        w_limit_q  <= w_limit_q + WordIdxW'(burst_len) + 1'b1;
      end
      if (w_read) begin
        w_idx_q <= w_idx_q + 1'b1;
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1'b1;
        if (m_axi_bresp != RespOkay) begin
          rec_error_q <= 1'b1;
        end
      end
    end
  end

  // Address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
      awlen_q   <= '0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
      awaddr_q  <= {rec_slot_addr_q, aw_burst_q, BurstBytesW'(0)};
      awlen_q   <= burst_len;
    end else if (aw_fire) begin
      awvalid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awaddr  = awaddr_q;
  assign m_axi_awlen   = AxiLenW'(awlen_q);

  // Data channel: one-cycle staging read into a small output FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_inflight_q <= 1'b0;
      w_last_s1    <= 1'b0;
    end else begin
      w_inflight_q <= w_read;
      if (w_read) begin
        w_last_s1 <= w_read_last;
      end
    end
  end

  assign w_fifo_in.last = w_last_s1;
  assign w_fifo_in.data = stage_rd_data;

  pxt_fifo #(
      .Width($bits(w_beat_t)),
      .Depth(WFifoDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_inflight_q),
      .in_ready (w_fifo_in_ready),
      .in_data  (w_fifo_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  // Hold WLAST low between bursts, so that it is known from reset on
  assign m_axi_wdata = w_fifo_out.data;
  assign m_axi_wlast = m_axi_wvalid && w_fifo_out.last;

  // Response channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;

  // Publish or refuse the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (regs_result_ring_clear) begin
      head_q <= '0;
    end else if (rec_retire && !rec_drop_q && !rec_failed) begin
      head_q <= head_inc;
    end
  end

  assign result_regs_ring_head = head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q     <= 1'b0;
      overflow_q    <= 1'b0;
      write_error_q <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      written_q     <= rec_retire && !rec_drop_q && !rec_failed;
      overflow_q    <= (rec_start && ring_full) || (rec_retire && !rec_drop_q && rec_failed);
      write_error_q <= rec_retire && !rec_drop_q && rec_failed;
      event_valid_q <= rec_retire && !rec_drop_q;
      if (rec_retire && !rec_drop_q) begin
        event_q.merged    <= '0;
        event_q.frame_num <= buf_frame_q[rd_buf_q];
        if (rec_failed) begin
          event_q.kind    <= EvError;
          event_q.payload <= EvPayloadW'(ErrWrite);
        end else begin
          event_q.kind    <= EvFrameDone;
          event_q.payload <= EvPayloadW'(rec_slot_q);
        end
      end
    end
  end

  assign writer_events_valid          = event_valid_q;
  assign writer_events_event          = event_q;
  assign result_count_record_written  = written_q;
  assign result_count_record_overflow = overflow_q;
  assign result_count_write_error     = write_error_q;

endmodule
