// Matcher candidate intake and window load

module pxt_match_load
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           det_match_valid,
    output logic                           det_match_ready,
    input  pxt_cand_beat_t                 det_match_beat,
    output logic                           match_store_req_valid,
    input  logic                           match_store_req_ready,
    output pxt_seg_req_t                   match_store_req,
    input  logic                           store_match_resp_valid,
    input  pxt_seg_resp_t                  store_match_resp,
    output logic                           match_store_release,
    output logic            [   BankW-1:0] match_store_release_bank,
    input  pxt_bank_state_t [NumBanks-1:0] store_match_bank_state,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the match threshold is used here
    input  pxt_live_t                      regs_match_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           frame_start,
    output pxt_frame_ctx_t                 frame_ctx,
    output pxt_frame_ctx_t                 frame_eof_ctx,
    output logic            [  ScoreW-1:0] frame_threshold,
    output logic                           frame_abort,
    output logic                           frame_end,
    input  logic                           frame_done,
    output logic            [    SeqW-1:0] start_count,
    output logic            [    SeqW-1:0] loaded_count,
    input  logic            [    SeqW-1:0] out_count,
    output pxt_match_rec_t  [NumSlots-1:0] records,
    output logic                           win_wr_en,
    output logic            [WinAddrW-1:0] win_wr_addr,
    output pxt_match_row_t                 win_wr_data
);

  typedef enum logic [1:0] {
    FrameIdle,
    FrameOpen,
    FrameDrain
  } frame_state_e;

  typedef enum logic {
    LoadIdle,
    LoadIssue
  } load_state_e;

  typedef enum logic [1:0] {
    ScanOff,
    ScanMask,
    ScanRun
  } scan_state_e;

  localparam int ReachDist = 6;
  localparam int unsigned StartRows = 7;
  localparam int unsigned TagW = SlotW + WinRowW + 1;

  frame_state_e                          frame_state_q;
  load_state_e                           load_state_q;
  scan_state_e                           scan_state_q;
  pxt_frame_ctx_t                        ctx_q;
  pxt_frame_ctx_t                        eof_ctx_q;
  logic           [  ScoreW-1:0]         threshold_q;
  logic                                  abort_q;
  logic                                  released_q;
  logic                                  release_q;
  logic           [CandCntW-1:0]         recv_count_q;
  logic           [CandCntW-1:0]         load_index_q;
  logic           [      YW-1:0]         last_y_q;
  logic           [    SeqW-1:0]         start_count_q;
  logic           [    SeqW-1:0]         loaded_count_q;

  // Candidate table
  logic           [MaxCands-1:0][XW-1:0] cand_x_q;
  logic           [MaxCands-1:0][YW-1:0] cand_y_q;
  logic signed    [    PixW-1:0]         bg_rd_data;

  // Candidate being loaded
  logic           [CandIdxW-1:0]         cur_index_q;
  logic           [      XW-1:0]         cur_x_q;
  logic           [      YW-1:0]         cur_y_q;
  logic signed    [    PixW-1:0]         cur_bg_q;
  logic                                  cur_first_q;
  logic           [ WinRowW-1:0]         req_row_q;
  logic                                  issue_done_q;

  // Neighbour scan
  logic           [MaxCands-1:0]         near_mask_q;
  logic           [NumPlace-1:0]         eligible_q;
  logic                                  pick_valid_q;
  logic           [CandIdxW-1:0]         pick_index_q;
  logic                                  rel_valid_q;
  logic signed    [         4:0]         rel_x_q;
  logic signed    [         4:0]         rel_y_q;
  logic                                  rel_earlier_q;
  logic                                  scan_done;

  pxt_match_rec_t [NumSlots-1:0]         records_q;

  logic                                  beat_take;
  logic                                  cand_take;
  logic                                  frame_active;
  logic                                  load_pending;
  logic                                  start_ok;
  logic                                  slot_free;
  logic                                  load_start;
  logic                                  load_drop;
  logic                                  load_finish;
  logic                                  req_take;
  logic           [   SlotW-1:0]         cur_slot;
  logic           [    SeqW-1:0]         in_flight;
  logic           [        YW:0]         start_row;

  // Take nothing in the first cycle after reset
  logic                                  up_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Candidate stream
  assign frame_active = (frame_state_q != FrameIdle);
  assign det_match_ready = up_q && (frame_state_q != FrameDrain);
  assign beat_take = det_match_valid && det_match_ready;
  assign cand_take       = beat_take && (frame_state_q == FrameOpen) &&
      (det_match_beat.kind == BeatItem) && (recv_count_q < CandCntW'(MaxCands));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FrameIdle;
      ctx_q         <= '0;
      eof_ctx_q     <= '0;
      threshold_q   <= '0;
      recv_count_q  <= '0;
      last_y_q      <= '0;
    end else begin
      case (frame_state_q)
        FrameIdle: begin
          if (beat_take && det_match_beat.kind == BeatSof) begin
            frame_state_q <= FrameOpen;
            ctx_q         <= det_match_beat.ctx;
            threshold_q   <= regs_match_live.match_threshold;
            recv_count_q  <= '0;
          end
        end
        FrameOpen: begin
          if (beat_take && det_match_beat.kind == BeatEof) begin
            frame_state_q <= FrameDrain;
            eof_ctx_q     <= det_match_beat.ctx;
          end
          if (cand_take) begin
            recv_count_q <= recv_count_q + 1'b1;
            last_y_q     <= det_match_beat.cand.y;
          end
        end
        default: begin
          if (frame_done) begin
            frame_state_q <= FrameIdle;
          end
        end
      endcase
    end
  end

  assign frame_start = beat_take && (frame_state_q == FrameIdle) &&
      (det_match_beat.kind == BeatSof);

  // Store positions for the neighbour compare
  always_ff @(posedge clk) begin
    if (cand_take) begin
      cand_x_q[recv_count_q[CandIdxW-1:0]] <= det_match_beat.cand.x;
      cand_y_q[recv_count_q[CandIdxW-1:0]] <= det_match_beat.cand.y;
    end
  end

  pxt_ram_1r1w #(
      .Depth(MaxCands),
      .Width(PixW)
  ) u_bg_ram (
      .clk    (clk),
      .wr_en  (cand_take),
      .wr_addr(recv_count_q[CandIdxW-1:0]),
      .wr_data(det_match_beat.cand.background),
      .rd_en  (load_start),
      .rd_addr(load_index_q[CandIdxW-1:0]),
      .rd_data(bg_rd_data)
  );

  // Start rule: every candidate within six rows below has arrived
  assign load_pending = frame_active && (load_index_q != recv_count_q);
  assign start_row = {1'b0, cand_y_q[load_index_q[CandIdxW-1:0]]} + (YW + 1)'(StartRows);
  assign start_ok = (frame_state_q == FrameDrain) || ({1'b0, last_y_q} >= start_row);
  assign in_flight = start_count_q - out_count;
  assign slot_free = (in_flight < SeqW'(NumSlots));
  assign load_start   = (load_state_q == LoadIdle) && load_pending && !abort_q && start_ok &&
      slot_free;
  assign load_drop = (load_state_q == LoadIdle) && load_pending && abort_q;
  assign load_finish = (load_state_q == LoadIssue) && issue_done_q && scan_done;
  assign cur_slot = start_count_q[SlotW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q  <= LoadIdle;
      load_index_q  <= '0;
      start_count_q <= '0;
      cur_index_q   <= '0;
      cur_x_q       <= '0;
      cur_y_q       <= '0;
      cur_first_q   <= 1'b0;
      req_row_q     <= '0;
      issue_done_q  <= 1'b0;
    end else begin
      cur_first_q <= load_start;
      if (frame_start) begin
        load_index_q <= '0;
      end else if (load_start || load_drop) begin
        load_index_q <= load_index_q + 1'b1;
      end
      if (load_start) begin
        load_state_q <= LoadIssue;
        cur_index_q  <= load_index_q[CandIdxW-1:0];
        cur_x_q      <= cand_x_q[load_index_q[CandIdxW-1:0]];
        cur_y_q      <= cand_y_q[load_index_q[CandIdxW-1:0]];
        req_row_q    <= '0;
        issue_done_q <= 1'b0;
      end
      if (req_take) begin
        req_row_q <= req_row_q + 1'b1;
        if (req_row_q == WinRowW'(WinSize - 1)) begin
          issue_done_q <= 1'b1;
        end
      end
      if (load_finish) begin
        load_state_q  <= LoadIdle;
        start_count_q <= start_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cur_first_q) begin
      cur_bg_q <= bg_rd_data;
    end
  end

  // Segment reads, one row of the neighbourhood each
  logic signed [ReadXW-1:0] left_x;
  assign left_x                = ReadXW'(signed'({1'b0, cur_x_q})) - ReadXW'(WinHalf);

  assign match_store_req_valid = (load_state_q == LoadIssue) && !issue_done_q;
  assign req_take              = match_store_req_valid && match_store_req_ready;

  always_comb begin
    match_store_req = '0;
    match_store_req.bank = ctx_q.bank;
    match_store_req.row = ReadYW'(signed'({1'b0, cur_y_q})) - ReadYW'(WinHalf) + ReadYW'(req_row_q);
    match_store_req.x = {left_x[ReadXW-1:1], 1'b0};
  end

  // Neighbour scan: every other candidate within reach removes the
  // placements that lie nearer to it
  function automatic logic [3:0] abs_diff(logic signed [4:0] a, logic signed [4:0] b);
    logic signed [4:0] diff;
    diff = a - b;
    return diff[4] ? 4'(-diff) : 4'(diff);
  endfunction

  logic [MaxCands-1:0] near_mask;
  logic [NumPlace-1:0] window_mask;
  logic [NumPlace-1:0] claimed;
  logic [CandIdxW-1:0] pick_index;

  always_comb begin
    for (int unsigned i = 0; i < MaxCands; i++) begin
      logic signed [XW+1:0] dx;
      logic signed [YW+1:0] dy;
      dx = signed'({2'b0, cand_x_q[i]}) - signed'({2'b0, cur_x_q});
      dy = signed'({2'b0, cand_y_q[i]}) - signed'({2'b0, cur_y_q});
      near_mask[i] = (CandCntW'(i) < recv_count_q) && (CandIdxW'(i) != cur_index_q) &&
          (dx >= -(XW + 2)'(ReachDist)) && (dx <= (XW + 2)'(ReachDist)) &&
          (dy >= -(YW + 2)'(ReachDist)) && (dy <= (YW + 2)'(ReachDist));
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumOffsets; e++) begin
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        logic signed [XW+1:0] px;
        logic signed [YW+1:0] py;
        px = signed'({2'b0, cur_x_q}) + (XW + 2)'(d) - (XW + 2)'(3);
        py = signed'({2'b0, cur_y_q}) + (YW + 2)'(e) - (YW + 2)'(3);
        window_mask[e*NumOffsets+d] = (px >= 0) && (py >= 0) &&
            (px < signed'({1'b0, ctx_q.cfg.win_width})) &&
            (py < signed'({1'b0, ctx_q.cfg.win_height}));
      end
    end
  end

  always_comb begin
    pick_index = '0;
    for (int i = MaxCands - 1; i >= 0; i--) begin
      if (near_mask_q[i]) begin
        pick_index = CandIdxW'(i);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumOffsets; e++) begin
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        logic [3:0] own_dist;
        logic [3:0] other_dist;
        logic [3:0] ax;
        logic [3:0] ay;
        logic [3:0] bx;
        logic [3:0] by;
        ax = abs_diff(5'(signed'(d)) - 5'sd3, 5'sd0);
        ay = abs_diff(5'(signed'(e)) - 5'sd3, 5'sd0);
        bx = abs_diff(5'(signed'(d)) - 5'sd3, 5'(rel_x_q));
        by = abs_diff(5'(signed'(e)) - 5'sd3, 5'(rel_y_q));
        own_dist = (ax > ay) ? ax : ay;
        other_dist = (bx > by) ? bx : by;
        claimed[e*NumOffsets+d] = (other_dist < own_dist) ||
            ((other_dist == own_dist) && rel_earlier_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state_q <= ScanOff;
      pick_valid_q <= 1'b0;
      rel_valid_q  <= 1'b0;
    end else begin
      pick_valid_q <= (scan_state_q == ScanRun) && (near_mask_q != '0);
      rel_valid_q  <= pick_valid_q;
      if (load_start) begin
        scan_state_q <= ScanMask;
      end else if (scan_state_q == ScanMask) begin
        scan_state_q <= ScanRun;
      end else if (load_finish) begin
        scan_state_q <= ScanOff;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_state_q == ScanMask) begin
      near_mask_q <= near_mask;
      eligible_q  <= window_mask;
    end else begin
      if (scan_state_q == ScanRun && near_mask_q != '0) begin
        near_mask_q[pick_index] <= 1'b0;
        pick_index_q            <= pick_index;
      end
      if (rel_valid_q) begin
        eligible_q <= eligible_q & ~claimed;
      end
    end
    if (pick_valid_q) begin
      rel_x_q       <= 5'(signed'({2'b0, cand_x_q[pick_index_q]}) - signed'({2'b0, cur_x_q}));
      rel_y_q       <= 5'(signed'({2'b0, cand_y_q[pick_index_q]}) - signed'({2'b0, cur_y_q}));
      rel_earlier_q <= (pick_index_q < cur_index_q);
    end
  end

  assign scan_done = (scan_state_q == ScanRun) && (near_mask_q == '0) && !pick_valid_q &&
      !rel_valid_q;

  // Candidate record
  always_ff @(posedge clk) begin
    if (load_finish) begin
      records_q[cur_slot].x          <= cur_x_q;
      records_q[cur_slot].y          <= cur_y_q;
      records_q[cur_slot].background <= cur_bg_q;
      records_q[cur_slot].eligible   <= eligible_q;
    end
  end

  // Responses: row tags wait in a FIFO, since responses have no ready
  logic [     TagW-1:0] tag_in;
  logic [     TagW-1:0] tag_out;
  logic                 tag_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // At most four reads are in flight, so the FIFO never fills
  logic                 tag_in_ready;
  logic [$clog2(9)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 resp_write;

  assign tag_in = {cur_slot, req_row_q, left_x[0]};

  pxt_fifo #(
      .Width(TagW),
      .Depth(8)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_take),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(store_match_resp_valid),
      .out_data (tag_out),
      .count    (tag_count)
  );

  assign resp_write = store_match_resp_valid && tag_valid;

  logic                          wr_en_q;
  logic           [WinAddrW-1:0] wr_addr_q;
  pxt_match_row_t                wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q        <= 1'b0;
      loaded_count_q <= '0;
    end else begin
      wr_en_q <= resp_write;
      if (wr_en_q && wr_addr_q[WinRowW-1:0] == WinRowW'(WinSize - 1)) begin
        loaded_count_q <= loaded_count_q + 1'b1;
      end
    end
  end

  // Keep the 15 pixels of the row and mark flagged codes invalid
  always_ff @(posedge clk) begin
    if (resp_write) begin
      wr_addr_q <= tag_out[TagW-1:1];
      for (int unsigned c = 0; c < WinSize; c++) begin
        logic [PixW-1:0] code;
        logic            lane_valid;
        code = store_match_resp.pix[c+tag_out[0]];
        lane_valid = store_match_resp.pix_valid[c+tag_out[0]] && (code != PixSatHigh) &&
            (code != PixSatLow);
        wr_data_q[c].valid <= lane_valid;
        wr_data_q[c].pix   <= lane_valid ? code : '0;
      end
    end
  end

  assign win_wr_en   = wr_en_q;
  assign win_wr_addr = wr_addr_q;
  assign win_wr_data = wr_data_q;

  // Abort seen on the bank or on a response. The bank is not watched after
  // the release, because it can then hold the next frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (frame_start) begin
      abort_q <= 1'b0;
    end else if (frame_active && !released_q &&
                 (store_match_bank_state[ctx_q.bank].aborted ||
                  (store_match_resp_valid && store_match_resp.aborted))) begin
      abort_q <= 1'b1;
    end
  end

  // Release the bank once the last read of the frame is accepted
  logic release_due;
  assign release_due = (frame_state_q == FrameDrain) && !released_q &&
      (load_state_q == LoadIdle) && !load_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
      release_q  <= 1'b0;
    end else begin
      release_q <= release_due;
      if (frame_start) begin
        released_q <= 1'b0;
      end else if (release_due) begin
        released_q <= 1'b1;
      end
    end
  end

  assign match_store_release = release_q;
  assign match_store_release_bank = ctx_q.bank;

  assign frame_ctx = ctx_q;
  assign frame_eof_ctx = eof_ctx_q;
  assign frame_threshold = threshold_q;
  assign frame_abort = abort_q;
  assign frame_end       = (frame_state_q == FrameDrain) && released_q && !release_q &&
      (load_state_q == LoadIdle) && !load_pending && (in_flight == '0);
  assign start_count = start_count_q;
  assign loaded_count = loaded_count_q;
  assign records = records_q;

endmodule
