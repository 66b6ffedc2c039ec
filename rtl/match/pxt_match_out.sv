// Matcher fit-window output

module pxt_match_out
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               frame_start,
    input  pxt_frame_ctx_t                     frame_ctx,
    input  pxt_frame_ctx_t                     frame_eof_ctx,
    input  logic                               frame_abort,
    input  logic                               frame_end,
    output logic                               frame_done,
    input  pxt_match_geom_t   [MaxSpecies-1:0] geom,
    input  pxt_match_rec_t    [  NumSlots-1:0] records,
    input  logic                               result_valid,
    input  pxt_match_result_t                  result,
    output logic              [      SeqW-1:0] out_count,
    input  logic                               win_wr_en,
    input  logic              [  WinAddrW-1:0] win_wr_addr,
    input  pxt_match_row_t                     win_wr_data,
    output logic                               match_fit_valid,
    input  logic                               match_fit_ready,
    output pxt_fit_beat_t                      match_fit_beat
);

  typedef enum logic [2:0] {
    OutIdle,
    OutSof,
    OutRun,
    OutCentre,
    OutRows,
    OutEof
  } out_state_e;

  localparam int unsigned RowFifoDepth = 4;
  localparam int unsigned RowCntW = TmplRowW;

  out_state_e                                     state_q;
  logic              [                  SeqW-1:0] out_count_q;
  logic              [               IonCntW-1:0] ion_count_q;
  logic                                           overflow_q;
  logic                                           centre_phase_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The accept bit and the pass count are settled before an ion starts
  pxt_match_result_t                              cur_q;
  pxt_match_geom_t                                cur_geom_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_fit_ion_t                                   ion_q;
  logic              [                  PixW-1:0] centre_pix_q;
  logic                                           centre_valid_q;
  logic              [               RowCntW-1:0] rows_issued_q;
  logic              [               RowCntW-1:0] rows_sent_q;

  // Results wait here while the fit stream is held
  logic                                           res_valid;
  logic                                           res_pop;
  pxt_match_result_t                              res;
  /* verilator lint_off UNUSEDSIGNAL */
  // Four candidates at most are in flight, so neither FIFO overflows
  logic                                           res_in_ready;
  logic              [    $clog2(NumSlots+1)-1:0] res_count;
  logic                                           row_fifo_in_ready;
  logic              [$clog2(RowFifoDepth+1)-1:0] row_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pxt_fifo #(
      .Width($bits(pxt_match_result_t)),
      .Depth(NumSlots)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid),
      .in_ready (res_in_ready),
      .in_data  (result),
      .out_valid(res_valid),
      .out_ready(res_pop),
      .out_data (res),
      .count    (res_count)
  );

  logic ion_begin;
  logic beat_take;
  logic row_take;
  logic row_last_take;

  assign res_pop   = (state_q == OutRun) && res_valid;
  assign ion_begin = res_pop && res.accept && !frame_abort && (ion_count_q < IonCntW'(MaxIons));
  assign beat_take = match_fit_valid && match_fit_ready;

  // Window memory, the fit windows' copy
  logic                          rd_en;
  logic           [WinAddrW-1:0] rd_addr;
  pxt_match_row_t                rd_data;

  pxt_ram_1r1w #(
      .Depth(WinDepth),
      .Width($bits(pxt_match_row_t))
  ) u_win_ram (
      .clk    (clk),
      .wr_en  (win_wr_en),
      .wr_addr(win_wr_addr),
      .wr_data(win_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Row reads, kept within the room left in the row FIFO
  logic                       row_fifo_valid;
  pxt_fit_row_t               row_fifo_out;
  logic                       issue_row;
  logic         [RowCntW-1:0] pending_rows;
  logic         [WinRowW-1:0] read_row;

  assign pending_rows = rows_issued_q - rows_sent_q;
  assign issue_row    = (state_q == OutRows) && (rows_issued_q < cur_geom_q.size) &&
      (pending_rows < RowCntW'(RowFifoDepth));
  assign read_row     = WinRowW'(cur_q.dy_idx) + WinRowW'(4) - WinRowW'(cur_geom_q.half) +
      rows_issued_q;

  always_comb begin
    rd_en   = 1'b0;
    rd_addr = '0;
    if (ion_begin) begin
      rd_en   = 1'b1;
      rd_addr = {res.slot, WinRowW'(res.dy_idx) + WinRowW'(4)};
    end else if (issue_row) begin
      rd_en   = 1'b1;
      rd_addr = {cur_q.slot, read_row};
    end
  end

  logic                         raw_valid_q;
  logic           [RowCntW-1:0] raw_row_q;
  pxt_match_row_t               raw_q;
  logic                         build_valid_q;
  pxt_fit_row_t                 build_q;
  logic                         rd_row_valid_q;
  logic           [RowCntW-1:0] rd_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_row_valid_q <= 1'b0;
      raw_valid_q    <= 1'b0;
      build_valid_q  <= 1'b0;
    end else begin
      rd_row_valid_q <= issue_row;
      raw_valid_q    <= rd_row_valid_q;
      build_valid_q  <= raw_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_row) begin
      rd_row_q <= rows_issued_q;
    end
    if (rd_row_valid_q) begin
      raw_q     <= rd_data;
      raw_row_q <= rd_row_q;
    end
  end

  // Cut the window columns out of the stored row
  pxt_match_pix_t [15:0] raw_wide;
  logic [WinRowW-1:0]    first_col;
  assign raw_wide  = {pxt_match_pix_t'('0), raw_q};
  assign first_col = WinRowW'(cur_q.dx_idx) + WinRowW'(4) - WinRowW'(cur_geom_q.half);

  always_ff @(posedge clk) begin
    if (raw_valid_q) begin
      build_q.row  <= raw_row_q;
      build_q.last <= (raw_row_q == cur_geom_q.size - 1'b1);
      for (int unsigned c = 0; c < MaxTmplSize; c++) begin
        logic [WinRowW-1:0] col;
        logic               in_window;
        col    = first_col + WinRowW'(c);
        in_window = (TmplSizeW'(c) < cur_geom_q.size);
        build_q.valid[c] <= in_window && raw_wide[col].valid;
        build_q.pix[c]   <= in_window ? raw_wide[col].pix : '0;
      end
    end
  end

  pxt_fifo #(
      .Width($bits(pxt_fit_row_t)),
      .Depth(RowFifoDepth)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_valid_q),
      .in_ready (row_fifo_in_ready),
      .in_data  (build_q),
      .out_valid(row_fifo_valid),
      .out_ready(row_take),
      .out_data (row_fifo_out),
      .count    (row_fifo_count)
  );

  assign row_take      = (state_q == OutRows) && row_fifo_valid && match_fit_ready;
  assign row_last_take = row_take && row_fifo_out.last;

  // Amplitude from the centre pixel
  logic signed [PixW:0] amplitude_wide;
  assign amplitude_wide = (PixW + 1)'(signed'(centre_pix_q)) -
      (PixW + 1)'(signed'(records[cur_q.slot].background));

  // Frame and ion sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= OutIdle;
      out_count_q    <= '0;
      ion_count_q    <= '0;
      overflow_q     <= 1'b0;
      centre_phase_q <= 1'b0;
      rows_issued_q  <= '0;
      rows_sent_q    <= '0;
    end else begin
      if (issue_row) begin
        rows_issued_q <= rows_issued_q + 1'b1;
      end
      if (row_take) begin
        rows_sent_q <= rows_sent_q + 1'b1;
      end
      case (state_q)
        OutIdle: begin
          if (frame_start) begin
            state_q     <= OutSof;
            ion_count_q <= '0;
            overflow_q  <= 1'b0;
          end
        end
        OutSof: begin
          if (beat_take) begin
            state_q <= OutRun;
          end
        end
        OutRun: begin
          if (res_pop) begin
            if (ion_begin) begin
              state_q        <= OutCentre;
              centre_phase_q <= 1'b0;
            end else begin
              out_count_q <= out_count_q + 1'b1;
              if (res.accept && !frame_abort) begin
                overflow_q <= 1'b1;
              end
            end
          end else if (frame_end) begin
            state_q <= OutEof;
          end
        end
        OutCentre: begin
          centre_phase_q <= 1'b1;
          if (centre_phase_q) begin
            state_q       <= OutRows;
            rows_issued_q <= '0;
            rows_sent_q   <= '0;
          end
        end
        OutRows: begin
          if (row_last_take) begin
            state_q     <= OutRun;
            out_count_q <= out_count_q + 1'b1;
            ion_count_q <= ion_count_q + 1'b1;
          end
        end
        default: begin
          if (beat_take) begin
            state_q <= OutIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ion_begin) begin
      cur_q      <= res;
      cur_geom_q <= geom[res.species];
    end
    if (state_q == OutCentre && !centre_phase_q) begin
      centre_pix_q   <= rd_data[WinRowW'(cur_q.dx_idx)+WinRowW'(4)].pix;
      centre_valid_q <= rd_data[WinRowW'(cur_q.dx_idx)+WinRowW'(4)].valid;
    end
    if (state_q == OutCentre && centre_phase_q) begin
      ion_q.species    <= cur_q.species;
      ion_q.scores     <= cur_q.scores;
      ion_q.best_score <= cur_q.best_score;
      ion_q.margin     <= cur_q.margin;
      ion_q.x          <= XW'(records[cur_q.slot].x + XW'(cur_q.dx_idx) - XW'(3));
      ion_q.y          <= YW'(records[cur_q.slot].y + YW'(cur_q.dy_idx) - YW'(3));
      ion_q.background <= records[cur_q.slot].background;
      if (!centre_valid_q) begin
        ion_q.amplitude <= '0;
      end else if (amplitude_wide > (PixW + 1)'(32767)) begin
        ion_q.amplitude <= PixW'(32767);
      end else if (amplitude_wide < -(PixW + 1)'(32768)) begin
        ion_q.amplitude <= PixW'(-32768);
      end else begin
        ion_q.amplitude <= PixW'(amplitude_wide);
      end
    end
  end

  // Fit stream beat
  always_comb begin
    match_fit_valid = 1'b0;
    match_fit_beat  = '0;
    case (state_q)
      OutSof: begin
        match_fit_valid     = 1'b1;
        match_fit_beat.kind = BeatSof;
        match_fit_beat.ctx  = frame_ctx;
      end
      OutRows: begin
        match_fit_valid     = row_fifo_valid;
        match_fit_beat.kind = BeatItem;
        match_fit_beat.ctx  = frame_ctx;
        match_fit_beat.ion  = ion_q;
        match_fit_beat.row  = row_fifo_out;
      end
      OutEof: begin
        match_fit_valid                        = 1'b1;
        match_fit_beat.kind                    = BeatEof;
        match_fit_beat.ctx                     = frame_eof_ctx;
        match_fit_beat.ctx.status.ion_overflow = frame_eof_ctx.status.ion_overflow || overflow_q;
        match_fit_beat.ctx.status.aborted      = frame_eof_ctx.status.aborted || frame_abort;
      end
      default: begin
      end
    endcase
  end

  assign frame_done = (state_q == OutEof) && beat_take;
  assign out_count  = out_count_q;

endmodule
