// Detector candidate buffer and output

module pxt_det_cand_buf
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           ctrl_cand_start,
    input  pxt_frame_ctx_t ctrl_cand_ctx,
    input  logic           ctrl_cand_abort,
    input  logic           ctrl_cand_done,
    input  logic           ctrl_cand_cal_error,
    output logic           cand_ctrl_slot_free,
    input  logic           nms_cand_valid,
    input  pxt_cand_t      nms_cand,
    output logic           det_match_valid,
    input  logic           det_match_ready,
    output pxt_cand_beat_t det_match_beat,
    output logic           det_count_cand_overflow
);

  localparam int unsigned Slots = 2;
  localparam int unsigned AddrW = $clog2(Slots * MaxCands);
  localparam int unsigned FifoDepth = 2;

  typedef enum logic [1:0] {
    OutSof   = 2'd0,
    OutItems = 2'd1,
    OutEof   = 2'd2
  } out_state_e;

  // Per-frame slots
  logic           [    Slots-1:0]               slot_busy_q;
  logic           [    Slots-1:0]               slot_done_q;
  logic           [    Slots-1:0]               slot_ovf_q;
  logic           [    Slots-1:0]               slot_aborted_q;
  logic           [    Slots-1:0]               slot_cal_q;
  logic           [    Slots-1:0][CandCntW-1:0] slot_count_q;
  pxt_frame_ctx_t [    Slots-1:0]               slot_ctx_q;
  logic                                         next_slot_q;
  logic                                         cur_slot_q;

  // Writes
  logic                                         wr_en;
  logic                                         drop;
  logic           [    AddrW-1:0]               wr_addr;

  // Output side
  out_state_e                                   out_state_q;
  logic                                         out_slot_q;
  logic           [ CandCntW-1:0]               rd_idx_q;
  logic                                         rd_en;
  logic                                         inflight_q;
  pxt_cand_t                                    ram_rd_data;
  pxt_cand_t      [FifoDepth-1:0]               fifo_q;
  logic                                         fifo_head_q;
  logic                                         fifo_tail_q;
  logic           [          1:0]               fifo_count_q;
  logic                                         fifo_push;
  logic                                         fifo_pop;
  logic                                         out_aborted;
  logic                                         items_done;
  logic                                         skid_in_valid;
  logic                                         skid_in_ready;
  pxt_cand_beat_t                               skid_in_beat;
  pxt_frame_ctx_t                               eof_ctx;

  assign cand_ctrl_slot_free = !slot_busy_q[next_slot_q];

  // Keep the first MaxCands candidates of the frame
  assign wr_en   = nms_cand_valid && (slot_count_q[cur_slot_q] != CandCntW'(MaxCands));
  assign drop    = nms_cand_valid && (slot_count_q[cur_slot_q] == CandCntW'(MaxCands));
  assign wr_addr = {cur_slot_q, slot_count_q[cur_slot_q][CandIdxW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q             <= '0;
      slot_done_q             <= '0;
      slot_ovf_q              <= '0;
      slot_aborted_q          <= '0;
      slot_cal_q              <= '0;
      slot_count_q            <= '0;
      slot_ctx_q              <= '0;
      next_slot_q             <= 1'b0;
      cur_slot_q              <= 1'b0;
      det_count_cand_overflow <= 1'b0;
    end else begin
      // Count the overflow at the end of frame, because an aborted frame counts none
      det_count_cand_overflow <= (out_state_q == OutEof) && skid_in_ready &&
          slot_ovf_q[out_slot_q] && !out_aborted;
      if (ctrl_cand_start) begin
        slot_busy_q[next_slot_q]    <= 1'b1;
        slot_done_q[next_slot_q]    <= 1'b0;
        slot_ovf_q[next_slot_q]     <= 1'b0;
        slot_aborted_q[next_slot_q] <= 1'b0;
        slot_cal_q[next_slot_q]     <= 1'b0;
        slot_count_q[next_slot_q]   <= '0;
        slot_ctx_q[next_slot_q]     <= ctrl_cand_ctx;
        cur_slot_q                  <= next_slot_q;
        next_slot_q                 <= !next_slot_q;
      end else begin
        if (wr_en) begin
          slot_count_q[cur_slot_q] <= slot_count_q[cur_slot_q] + CandCntW'(1);
        end
        if (drop) begin
          slot_ovf_q[cur_slot_q] <= 1'b1;
        end
        if (ctrl_cand_abort) begin
          slot_aborted_q[cur_slot_q] <= 1'b1;
        end
        if (ctrl_cand_done) begin
          slot_done_q[cur_slot_q] <= 1'b1;
          slot_cal_q[cur_slot_q]  <= ctrl_cand_cal_error;
        end
      end
      if ((out_state_q == OutEof) && skid_in_ready) begin
        slot_busy_q[out_slot_q] <= 1'b0;
      end
    end
  end

  pxt_ram_1r1w #(
      .Depth(Slots * MaxCands),
      .Width($bits(pxt_cand_t))
  ) u_cand_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(nms_cand),
      .rd_en  (rd_en),
      .rd_addr({out_slot_q, rd_idx_q[CandIdxW-1:0]}),
      .rd_data(ram_rd_data)
  );

  // Read ahead into a two-entry queue. The beat leaving this cycle frees its entry
  // already, so that a frame streams out at one beat a cycle.
  assign out_aborted = slot_aborted_q[out_slot_q];
  assign rd_en = (out_state_q == OutItems) && !out_aborted &&
      (rd_idx_q != slot_count_q[out_slot_q]) &&
      ((fifo_count_q + 2'(inflight_q) - 2'(fifo_pop)) < 2'(FifoDepth));
  assign fifo_push = inflight_q && !out_aborted;
  assign fifo_pop = (out_state_q == OutItems) && (fifo_count_q != '0) && !out_aborted &&
      skid_in_ready;
  assign items_done = slot_done_q[out_slot_q] && !inflight_q &&
      (out_aborted || ((rd_idx_q == slot_count_q[out_slot_q]) && (fifo_count_q == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q   <= 1'b0;
      fifo_head_q  <= 1'b0;
      fifo_tail_q  <= 1'b0;
      fifo_count_q <= '0;
    end else begin
      inflight_q <= rd_en;
      if (out_aborted) begin
        fifo_head_q  <= 1'b0;
        fifo_tail_q  <= 1'b0;
        fifo_count_q <= '0;
      end else begin
        if (fifo_push) begin
          fifo_tail_q <= !fifo_tail_q;
        end
        if (fifo_pop) begin
          fifo_head_q <= !fifo_head_q;
        end
        fifo_count_q <= fifo_count_q + 2'(fifo_push) - 2'(fifo_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_tail_q] <= ram_rd_data;
    end
  end

  // Walk SOF, items and EOF of each frame in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OutSof;
      out_slot_q  <= 1'b0;
      rd_idx_q    <= '0;
    end else begin
      if (rd_en) begin
        rd_idx_q <= rd_idx_q + CandCntW'(1);
      end
      case (out_state_q)
        OutSof: begin
          if (slot_busy_q[out_slot_q] && skid_in_ready) begin
            out_state_q <= OutItems;
            rd_idx_q    <= '0;
          end
        end
        OutItems: begin
          if (items_done) begin
            out_state_q <= OutEof;
          end
        end
        default: begin
          if (skid_in_ready) begin
            out_state_q <= OutSof;
            out_slot_q  <= !out_slot_q;
          end
        end
      endcase
    end
  end

  // Final status of the frame
  always_comb begin
    eof_ctx = slot_ctx_q[out_slot_q];
    eof_ctx.status.cand_overflow = eof_ctx.status.cand_overflow || slot_ovf_q[out_slot_q];
    eof_ctx.status.cal_error = eof_ctx.status.cal_error || slot_cal_q[out_slot_q];
    eof_ctx.status.aborted = eof_ctx.status.aborted || out_aborted;
  end

  always_comb begin
    skid_in_beat     = '0;
    skid_in_beat.ctx = slot_ctx_q[out_slot_q];
    skid_in_valid    = 1'b0;
    case (out_state_q)
      OutSof: begin
        skid_in_beat.kind = BeatSof;
        skid_in_valid     = slot_busy_q[out_slot_q];
      end
      OutItems: begin
        skid_in_beat.kind = BeatItem;
        skid_in_beat.cand = fifo_q[fifo_head_q];
        skid_in_valid     = (fifo_count_q != '0) && !out_aborted;
      end
      default: begin
        skid_in_beat.kind = BeatEof;
        skid_in_beat.ctx  = eof_ctx;
        skid_in_valid     = 1'b1;
      end
    endcase
  end

  pxt_skid #(
      .Width($bits(pxt_cand_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_beat),
      .out_valid(det_match_valid),
      .out_ready(det_match_ready),
      .out_data (det_match_beat)
  );

endmodule
