// Ingest checker

module pxt_ingest_chk
  import pxt_pkg::*;
(
    input logic                                clk,
    // The reset is also sampled, to check the stream is stalled during it
    /* verilator lint_off SYNCASYNCNET */
    input logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                s_axis_pix_tready,
    input logic                                regs_ingest_commit_pending,
    input logic                                ingest_regs_capture,
    input logic                                store_ingest_bank_free,
    input logic           [         BankW-1:0] store_ingest_bank,
    input logic                                ingest_store_wr_valid,
    input pxt_pix_wr_t                         ingest_store_wr,
    input logic           [        WidthW-1:0] ingest_store_width,
    input logic           [       HeightW-1:0] ingest_store_height,
    input logic                                ingest_store_abort,
    input logic                                ingest_det_ctx_valid,
    // The configuration part of the context is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_frame_ctx_t                      ingest_det_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                ingest_count_frame_seen,
    input logic                                ingest_count_frame_accepted,
    input logic           [NumAbortCauses-1:0] ingest_count_abort_cause,
    input logic                                ingest_count_flagged_pixel,
    input logic                                ingest_result_err_valid,
    input pxt_err_e                            ingest_result_err_code,
    input logic                                cal_ingest_valid,
    input logic                                ingest_cal_take,
    input logic                                ingest_store_cal_error,
    input logic                                ingest_regs_frame_start,
    input logic                                cal_pend_q,
    input logic                                err_valid,
    input logic                                cal_err_now
);

  logic                 wr_sof;
  logic                 wr_more;
  logic [       XW-1:0] width_last;
  logic [       YW-1:0] height_last;
  logic                 open_q;
  logic [       XW-1:0] next_x_q;
  logic [       YW-1:0] next_y_q;
  logic [       XW-1:0] width_last_q;
  logic [       YW-1:0] height_last_q;
  logic                 numbered_q;
  logic [FrameNumW-1:0] frame_num_q;

  assign wr_sof      = ingest_store_wr_valid && ingest_store_wr.sof;
  assign wr_more     = ingest_store_wr_valid && !ingest_store_wr.sof;
  assign width_last  = wr_sof ? XW'(ingest_store_width - 1'b1) : width_last_q;
  assign height_last = wr_sof ? YW'(ingest_store_height - 1'b1) : height_last_q;

  // Follow the frame being written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      next_x_q      <= '0;
      next_y_q      <= '0;
      width_last_q  <= '0;
      height_last_q <= '0;
      numbered_q    <= 1'b0;
      frame_num_q   <= '0;
    end else begin
      if (ingest_store_abort) begin
        open_q <= 1'b0;
      end
      if (ingest_store_wr_valid) begin
        open_q <= !ingest_store_wr.eof;
        if (ingest_store_wr.eol) begin
          next_x_q <= '0;
          next_y_q <= ingest_store_wr.y + 1'b1;
        end else begin
          next_x_q <= ingest_store_wr.x + 1'b1;
          next_y_q <= ingest_store_wr.y;
        end
      end
      if (wr_sof) begin
        width_last_q  <= width_last;
        height_last_q <= height_last;
        numbered_q    <= 1'b1;
        frame_num_q   <= ingest_det_ctx.frame_num;
      end
    end
  end

  // Frame store write stream
  a_sof_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sof |-> ingest_store_wr.x == '0 && ingest_store_wr.y == '0)
  else $error("pxt_ingest_chk %m: start of frame not at the origin");

  a_sof_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sof |-> ingest_store_width >= WidthW'(16) && ingest_store_width <= WidthW'(MaxWidth) &&
      ingest_store_height >= HeightW'(8) && ingest_store_height <= HeightW'(MaxHeight))
  else
    $error(
        "pxt_ingest_chk %m: frame size %0dx%0d out of range",
        ingest_store_width,
        ingest_store_height
    );

  a_sof_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_sof |-> store_ingest_bank_free)
  else $error("pxt_ingest_chk %m: start of frame written while no bank is free");

  // The context of a frame is offered before its first write
  a_sof_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_sof |-> ingest_det_ctx.bank == store_ingest_bank &&
      (!numbered_q || ingest_det_ctx.frame_num == frame_num_q + 1'b1))
  else $error("pxt_ingest_chk %m: context does not match the start of frame");

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_more |-> open_q && !ingest_store_abort)
  else $error("pxt_ingest_chk %m: pixel written outside an open frame");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_more |-> ingest_store_wr.x == next_x_q && ingest_store_wr.y == next_y_q)
  else
    $error(
        "pxt_ingest_chk %m: pixel (%0d,%0d) out of raster order, expected (%0d,%0d)",
        ingest_store_wr.x,
        ingest_store_wr.y,
        next_x_q,
        next_y_q
    );

  a_write_eol :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_store_wr_valid |-> ingest_store_wr.eol == (ingest_store_wr.x == width_last) &&
      ingest_store_wr.x <= width_last)
  else $error("pxt_ingest_chk %m: eol wrong at x %0d", ingest_store_wr.x);

  a_write_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_store_wr_valid |->
      ingest_store_wr.eof == (ingest_store_wr.eol && ingest_store_wr.y == height_last))
  else $error("pxt_ingest_chk %m: eof wrong at line %0d", ingest_store_wr.y);

  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_store_abort |-> open_q)
  else $error("pxt_ingest_chk %m: abort with no frame open");

  // Commit capture and stream stalls
  a_capture_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_regs_capture |-> regs_ingest_commit_pending)
  else $error("pxt_ingest_chk %m: capture with no commit pending");

  a_capture_stall :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_regs_capture |-> !s_axis_pix_tready)
  else $error("pxt_ingest_chk %m: pixel taken in a capture cycle");

  // Skip the first clock edge after a random start
  logic edge_seen;

  pxt_first_edge u_first_edge (
      .clk      (clk),
      .edge_seen(edge_seen)
  );

  a_reset_stall :
  assert property (@(posedge clk) !rst_n && edge_seen |-> !s_axis_pix_tready && !ingest_regs_capture)
  else $error("pxt_ingest_chk %m: tready or capture high in reset");

  // Counters and events
  a_cause_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ingest_count_abort_cause
  ) && ((ingest_count_abort_cause != '0) ==
        (ingest_result_err_valid && ingest_result_err_code != ErrCal)))
  else $error("pxt_ingest_chk %m: abort cause pulses do not match the error event");

  a_cause_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_result_err_valid && ingest_result_err_code != ErrCal |->
      ingest_count_abort_cause[3'(ingest_result_err_code)] &&
      ingest_result_err_code < pxt_err_e'(NumAbortCauses))
  else $error("pxt_ingest_chk %m: error code does not match the counted cause");

  // Calibration of the pixels
  a_cal_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_cal_take |-> cal_ingest_valid)
  else $error("pxt_ingest_chk %m: calibration taken while none is there");

  a_cal_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cal_pend_q && err_valid |-> !cal_err_now)
  else $error("pxt_ingest_chk %m: a calibration error event was overwritten");

  a_cal_error_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_store_cal_error |-> ingest_store_wr_valid)
  else $error("pxt_ingest_chk %m: calibration error mark without a written pixel");

  a_frame_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_regs_frame_start |=> !ingest_regs_frame_start)
  else $error("pxt_ingest_chk %m: frame start longer than one cycle");

  a_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_count_flagged_pixel == (ingest_store_wr_valid &&
      (ingest_store_wr.data == PixSatHigh || ingest_store_wr.data == PixSatLow)))
  else $error("pxt_ingest_chk %m: flagged pixel count does not match the written code");

  a_ctx_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_det_ctx_valid |-> !ingest_det_ctx.status.aborted &&
      !ingest_det_ctx.status.cand_overflow && !ingest_det_ctx.status.ion_overflow &&
      !ingest_det_ctx.status.tracks_cleared && !ingest_det_ctx.status.reserved)
  else $error("pxt_ingest_chk %m: context status other than a calibration error");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_pix_tready,
        ingest_regs_capture,
        ingest_store_wr_valid,
        ingest_store_abort,
        ingest_det_ctx_valid,
        ingest_count_frame_seen,
        ingest_count_frame_accepted,
        ingest_count_abort_cause,
        ingest_count_flagged_pixel,
        ingest_result_err_valid
      }
  ))
  else $error("pxt_ingest_chk %m: X on a control output");

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_store_wr_valid |-> !$isunknown(
      ingest_store_wr
  ))
  else $error("pxt_ingest_chk %m: X in a written pixel");

endmodule
