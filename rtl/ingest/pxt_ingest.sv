// Pixel stream ingest

module pxt_ingest
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                s_axis_pix_tvalid,
    output logic                                s_axis_pix_tready,
    input  logic           [          PixW-1:0] s_axis_pix_tdata,
    input  logic                                s_axis_pix_tuser,
    input  logic                                s_axis_pix_tlast,
    input  logic                                regs_ingest_enable,
    input  pxt_cfg_t                            regs_ingest_cfg,
    input  logic                                regs_ingest_commit_pending,
    output logic                                ingest_regs_capture,
    output logic                                ingest_regs_frame_active,
    output logic                                ingest_regs_frame_held,
    output logic                                ingest_regs_frame_start,
    output logic                                ingest_regs_frame_set,
    // Only the calibration fields of the live set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_live_t                           regs_ingest_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                store_ingest_bank_free,
    input  logic           [         BankW-1:0] store_ingest_bank,
    input  logic                                cal_ingest_valid,
    input  pxt_cal_pix_t                        cal_ingest_pix,
    output logic                                ingest_cal_take,
    output logic                                ingest_cal_abort,
    output logic                                ingest_store_wr_valid,
    output pxt_pix_wr_t                         ingest_store_wr,
    output logic           [        WidthW-1:0] ingest_store_width,
    output logic           [       HeightW-1:0] ingest_store_height,
    output logic                                ingest_store_abort,
    output logic                                ingest_store_cal_error,
    output logic                                ingest_det_ctx_valid,
    input  logic                                ingest_det_ctx_ready,
    output pxt_frame_ctx_t                      ingest_det_ctx,
    output logic                                ingest_count_frame_seen,
    output logic                                ingest_count_frame_accepted,
    output logic           [NumAbortCauses-1:0] ingest_count_abort_cause,
    output logic                                ingest_count_flagged_pixel,
    output logic                                ingest_count_cal_error,
    output logic                                ingest_result_err_valid,
    output pxt_err_e                            ingest_result_err_code,
    output logic           [     FrameNumW-1:0] ingest_result_err_frame
);

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StFrame = 2'd1,
    StDrop  = 2'd2
  } state_e;

  // Framing state
  state_e                           state_q;
  state_e                           state_d;
  logic                             run_q;
  logic             [       XW-1:0] x_q;
  logic             [       XW-1:0] x_d;
  logic             [       YW-1:0] y_q;
  logic             [       YW-1:0] y_d;
  logic             [       XW-1:0] width_last_q;
  logic             [       YW-1:0] height_last_q;
  logic                             line_end;
  logic                             frame_end;

  // Frame start
  logic             [FrameNumW-1:0] frame_next_q;
  logic             [FrameNumW-1:0] frame_cur_q;
  logic             [    BankW-1:0] frame_bank_q;
  logic                             sof_pend_q;
  logic                             cfg_load_q;
  logic                             start_ok;
  logic                             start;
  logic             [     PixW-1:0] start_data;
  logic                             start_last;
  logic                             start_short_q;
  logic                             start_short_d;
  logic                             short_late_q;
  logic                             short_raise;

  // Held start-of-frame pixel
  logic                             hold_valid_q;
  logic             [     PixW-1:0] hold_data_q;
  logic                             hold_last_q;
  logic                             hold_load;

  // Commit capture
  logic                             capture_q;
  logic                             capture_d;

  // Pixel handshake
  logic                             pix_take;
  pxt_ingest_side_t                 code_in_side;

  // Calibration of the frame
  logic             [     PixW-1:0] cal_offset_q;
  logic             [    GainW-1:0] cal_gain_q;
  logic             [     PixW-1:0] pix_offset;
  logic             [    GainW-1:0] pix_gain;
  logic                             maps_start;
  logic                             maps_enable_q;
  logic                             cal_ok;
  logic                             frame_maps_q;
  logic                             frame_list_q;
  logic                             row0_error_q;
  logic                             cal_take;
  logic                             cal_use_map;
  logic                             cal_err_now;
  logic             [FrameNumW-1:0] cal_err_frame;
  logic                             cal_pend_q;
  logic             [FrameNumW-1:0] cal_pend_frame_q;
  logic                             cal_err_q;
  logic                             cal_abort_q;

  // Beat into the conversion
  logic                             pix_write;
  logic             [     PixW-1:0] pix_data;
  pxt_ingest_side_t                 pix_side;
  pxt_ingest_side_t                 code_side;
  logic                             code_valid;
  logic             [     PixW-1:0] code_data;
  // The replacement stage counts flags on the code it writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             code_flagged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             store_valid;
  // The abort and list marks of a written beat stay inside ingest
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_ingest_side_t                 store_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [     PixW-1:0] store_data;
  logic                             store_abort;
  logic                             store_flagged;

  // Errors and counts
  logic                             err_valid;
  pxt_err_e                         err_code;
  logic             [FrameNumW-1:0] err_frame;
  logic                             accepted;
  logic                             err_valid_q;
  pxt_err_e                         err_code_q;
  logic             [FrameNumW-1:0] err_frame_q;
  logic                             frame_seen_q;
  logic                             accepted_q;

  // Frame context
  logic                             ctx_valid_q;
  pxt_frame_ctx_t                   ctx_q;

  // Take pixels only when nothing is held, no capture is under way and, in a
  // frame with maps, the next pixel's calibration is there
  assign s_axis_pix_tready = run_q && !hold_valid_q && !capture_q &&
      !(state_q == StFrame && frame_maps_q && !cal_ingest_valid);
  assign pix_take = s_axis_pix_tvalid && s_axis_pix_tready;

  assign line_end = (x_q == width_last_q);
  assign frame_end = (y_q == height_last_q);

  // A frame with maps starts on its prepared row 0, which a capture replaces
  assign maps_start = maps_enable_q;
  assign cal_ok = !maps_start || (cal_ingest_valid && cal_ingest_pix.frame_first && !capture_q);

  // A start waits until the store has seen the previous start of frame
  assign start_ok = !sof_pend_q && store_ingest_bank_free &&
      (!ctx_valid_q || ingest_det_ctx_ready) && cal_ok;

  // Decide what the pixel does
  always_comb begin
    state_d              = state_q;
    x_d                  = x_q;
    y_d                  = y_q;
    start                = 1'b0;
    start_data           = s_axis_pix_tdata;
    start_last           = s_axis_pix_tlast;
    start_short_d        = 1'b0;
    hold_load            = 1'b0;
    pix_write            = 1'b0;
    pix_data             = s_axis_pix_tdata;
    pix_side             = '0;
    pix_side.x           = x_q;
    pix_side.y           = y_q;
    accepted             = 1'b0;

    // A start pixel with tlast is a short line, reported one cycle after
    // its start of frame so that the store opens the bank before the abort.
    pix_side.abort_frame = start_short_q;
    err_valid            = short_raise;
    err_code             = ErrShortLine;
    err_frame            = frame_cur_q;

    if (hold_valid_q) begin
      if (start_ok && (capture_q || !regs_ingest_commit_pending)) begin
        start      = 1'b1;
        start_data = hold_data_q;
        start_last = hold_last_q;
      end
    end else if (pix_take) begin
      if (s_axis_pix_tuser) begin
        if (state_q == StFrame) begin
          pix_side.abort_frame = 1'b1;
          err_valid            = 1'b1;
          err_code             = (x_q == '0) ? ErrLineCount : ErrSofMidLine;
        end
        if (!regs_ingest_enable) begin
          state_d = StDrop;
        end else if (start_ok && !regs_ingest_commit_pending) begin
          start = 1'b1;
        end else begin
          hold_load = 1'b1;
          state_d   = StIdle;
        end
      end else begin
        unique case (state_q)
          StFrame: begin
            if (s_axis_pix_tlast != line_end) begin
              pix_side.abort_frame = 1'b1;
              err_valid            = 1'b1;
              err_code             = line_end ? ErrLongLine : ErrShortLine;
              state_d              = StDrop;
            end else begin
              pix_write    = 1'b1;
              pix_side.eol = line_end;
              pix_side.eof = line_end && frame_end;
              if (!line_end) begin
                x_d = x_q + 1'b1;
              end else if (!frame_end) begin
                x_d = '0;
                y_d = y_q + 1'b1;
              end else begin
                accepted = 1'b1;
                state_d  = StIdle;
              end
            end
          end
          StIdle: begin
            if (regs_ingest_enable) begin
              err_valid = 1'b1;
              err_code  = ErrMissingStart;
              err_frame = frame_next_q;
            end
            state_d = StDrop;
          end
          default: begin
          end
        endcase
      end
    end

    if (start) begin
      pix_write    = 1'b1;
      pix_data     = start_data;
      pix_side.sof = 1'b1;
      pix_side.x   = '0;
      pix_side.y   = '0;
      x_d          = XW'(1);
      y_d          = '0;
      if (start_last) begin
        start_short_d = 1'b1;
        state_d       = StDrop;
      end else begin
        state_d = StFrame;
      end
    end
  end

  // Let the calibration event of a start pixel go ahead of its short line
  assign short_raise = (start_short_q && !cal_pend_q) || short_late_q;

  // Capture a pending commit in a cycle with no frame in progress
  assign capture_d  = run_q && regs_ingest_commit_pending && !capture_q && (state_d != StFrame);

  // Select the calibration of this pixel; a row with a read error uses the
  // global values of the frame
  assign cal_take    = pix_write && (start ? maps_start : frame_maps_q);
  assign cal_use_map = cal_take && !cal_ingest_pix.row_error;
  always_comb begin
    pix_offset = start ? regs_ingest_live.cal_offset : cal_offset_q;
    pix_gain   = start ? regs_ingest_live.cal_gain : cal_gain_q;
    if (cal_use_map) begin
      pix_offset = cal_ingest_pix.offset;
      pix_gain   = cal_ingest_pix.gain;
    end
  end

  // Mark listed pixels and the first pixel of a row with a read error
  always_comb begin
    code_in_side           = pix_side;
    code_in_side.list      = start ? (maps_start && cal_ingest_pix.list) : frame_list_q;
    code_in_side.bad       = cal_take && cal_ingest_pix.bad;
    code_in_side.cal_error = cal_err_now;
  end

  assign cal_err_now   = cal_take && cal_ingest_pix.row_first && cal_ingest_pix.row_error;
  assign cal_err_frame = start ? frame_next_q : frame_cur_q;

  // Register the map enable; the calibration fetch keeps the same copy, so
  // both agree on every frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maps_enable_q <= 1'b0;
    end else begin
      maps_enable_q <= regs_ingest_live.cal_enable;
    end
  end

  // Update the framing state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      state_q       <= StIdle;
      x_q           <= '0;
      y_q           <= '0;
      start_short_q <= 1'b0;
      short_late_q  <= 1'b0;
      capture_q     <= 1'b0;
    end else begin
      run_q         <= 1'b1;
      state_q       <= state_d;
      x_q           <= x_d;
      y_q           <= y_d;
      start_short_q <= start_short_d;
      short_late_q  <= start_short_q && cal_pend_q;
      capture_q     <= capture_d;
    end
  end

  // Hold a start of frame that cannot start yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_data_q  <= '0;
      hold_last_q  <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
      hold_data_q  <= s_axis_pix_tdata;
      hold_last_q  <= s_axis_pix_tlast;
    end else if (start) begin
      hold_valid_q <= 1'b0;
    end
  end

  // Number the frame and claim its bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_next_q <= '0;
      frame_cur_q  <= '0;
      frame_bank_q <= '0;
      cal_offset_q <= '0;
      cal_gain_q   <= '0;
      frame_maps_q <= 1'b0;
      frame_list_q <= 1'b0;
      row0_error_q <= 1'b0;
    end else if (start) begin
      frame_next_q <= frame_next_q + 1'b1;
      frame_cur_q  <= frame_next_q;
      frame_bank_q <= store_ingest_bank;
      cal_offset_q <= regs_ingest_live.cal_offset;
      cal_gain_q   <= regs_ingest_live.cal_gain;
      frame_maps_q <= maps_start;
      frame_list_q <= maps_start && cal_ingest_pix.list;
      row0_error_q <= maps_start && cal_ingest_pix.row_error;
    end
  end

  // Hold the next start until the store has seen this start of frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_pend_q <= 1'b0;
    end else if (start) begin
      sof_pend_q <= 1'b1;
    end else if (store_valid && store_side.sof) begin
      sof_pend_q <= 1'b0;
    end
  end

  // Sample the configuration one cycle after the start, when a capture made
  // in the start cycle is visible
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_load_q <= 1'b0;
    end else begin
      cfg_load_q <= start;
    end
  end

  // Latch the window of the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_last_q  <= '0;
      height_last_q <= '0;
    end else if (cfg_load_q) begin
      width_last_q  <= XW'(regs_ingest_cfg.win_width - 1'b1);
      height_last_q <= YW'(regs_ingest_cfg.win_height - 1'b1);
    end
  end

  // Offer the frame context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
    end else if (cfg_load_q) begin
      ctx_valid_q <= 1'b1;
    end else if (ingest_det_ctx_ready) begin
      ctx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (cfg_load_q) begin
      ctx_q.frame_num        <= frame_cur_q;
      ctx_q.bank             <= frame_bank_q;
      ctx_q.cfg              <= regs_ingest_cfg;
      ctx_q.status           <= '0;
      ctx_q.status.cal_error <= row0_error_q;
    end
  end

  // Convert and write
  pxt_ingest_convert #(
      .SideW($bits(pxt_ingest_side_t))
  ) u_convert (
      .clk         (clk),
      .rst_n       (rst_n),
      .pix_valid   (pix_write),
      .pix_side    (code_in_side),
      .pix_raw     (pix_data),
      .pix_offset  (pix_offset),
      .pix_gain    (pix_gain),
      .code_valid  (code_valid),
      .code_side   (code_side),
      .code_data   (code_data),
      .code_flagged(code_flagged)
  );

  // Replace listed pixels
  pxt_ingest_replace u_replace (
      .clk          (clk),
      .rst_n        (rst_n),
      .code_valid   (code_valid),
      .code_side    (code_side),
      .code_data    (code_data),
      .store_valid  (store_valid),
      .store_side   (store_side),
      .store_data   (store_data),
      .store_abort  (store_abort),
      .store_flagged(store_flagged)
  );

  // Report errors and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      frame_seen_q <= 1'b0;
      accepted_q   <= 1'b0;
      cal_err_q    <= 1'b0;
      cal_abort_q  <= 1'b0;
    end else begin
      err_valid_q  <= err_valid || cal_pend_q || cal_err_now;
      frame_seen_q <= start;
      accepted_q   <= accepted;
      cal_err_q    <= cal_err_now;
      cal_abort_q  <= pix_side.abort_frame && frame_maps_q;
    end
  end

  // A calibration error event gives way to a framing event in the same cycle
  // and goes out in the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_code_q       <= ErrShortLine;
      err_frame_q      <= '0;
      cal_pend_q       <= 1'b0;
      cal_pend_frame_q <= '0;
    end else if (err_valid) begin
      err_code_q  <= err_code;
      err_frame_q <= err_frame;
      cal_pend_q  <= cal_pend_q || cal_err_now;
      if (cal_err_now) begin
        cal_pend_frame_q <= cal_err_frame;
      end
    end else if (cal_pend_q) begin
      err_code_q       <= ErrCal;
      err_frame_q      <= cal_pend_frame_q;
      cal_pend_q       <= cal_err_now;
      cal_pend_frame_q <= cal_err_frame;
    end else if (cal_err_now) begin
      err_code_q  <= ErrCal;
      err_frame_q <= cal_err_frame;
    end
  end

  // Decode the abort counts
  always_comb begin
    for (int unsigned cause = 0; cause < NumAbortCauses; cause++) begin
      ingest_count_abort_cause[cause] = err_valid_q && (err_code_q == pxt_err_e'(cause));
    end
  end

  assign ingest_regs_capture         = capture_q;
  assign ingest_regs_frame_active    = state_q == StFrame;
  assign ingest_regs_frame_held      = hold_valid_q;
  assign ingest_regs_frame_start     = cfg_load_q;
  assign ingest_regs_frame_set       = regs_ingest_cfg.tmpl_set;
  assign ingest_cal_take             = cal_take;
  assign ingest_cal_abort            = cal_abort_q;
  assign ingest_store_wr_valid       = store_valid;
  assign ingest_store_wr.sof         = store_side.sof;
  assign ingest_store_wr.eol         = store_side.eol;
  assign ingest_store_wr.eof         = store_side.eof;
  assign ingest_store_wr.x           = store_side.x;
  assign ingest_store_wr.y           = store_side.y;
  assign ingest_store_wr.data        = store_data;
  assign ingest_store_width          = ctx_q.cfg.win_width;
  assign ingest_store_height         = ctx_q.cfg.win_height;
  assign ingest_store_abort          = store_abort;
  assign ingest_store_cal_error      = store_valid && store_side.cal_error;
  assign ingest_det_ctx_valid        = ctx_valid_q;
  assign ingest_det_ctx              = ctx_q;
  assign ingest_count_frame_seen     = frame_seen_q;
  assign ingest_count_frame_accepted = accepted_q;
  assign ingest_count_flagged_pixel  = store_flagged;
  assign ingest_count_cal_error      = cal_err_q;
  assign ingest_result_err_valid     = err_valid_q;
  assign ingest_result_err_code      = err_code_q;
  assign ingest_result_err_frame     = err_frame_q;

endmodule
