// Fitter checker

module pxt_fitter_chk
  import pxt_pkg::*;
  import pxt_fit_pkg::VarW;
  import pxt_fit_pkg::RsqrtStages;
  import pxt_fit_pkg::FitPosW;
  import pxt_fit_pkg::FitPosFrac;
(
    input logic                              clk,
    // The reset clears the checker's flops and disables its properties
    /* verilator lint_off SYNCASYNCNET */
    input logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                              match_fit_valid,
    input logic                              match_fit_ready,
    input pxt_fit_beat_t                     match_fit_beat,
    input logic                              fit_track_valid,
    input logic                              fit_track_ready,
    input pxt_ion_beat_t                     fit_track_beat,
    input logic                              upd_valid,
    input logic                              engine_in_round,
    input logic          [      IonCntW-1:0] engine_count,
    input logic          [      IonCntW-1:0] engine_updates,
    input logic          [              1:0] half_empty,
    input logic          [              1:0] half_filling,
    input logic          [              1:0] half_full,
    input logic                              fill_half,
    input logic                              fit_half,
    input logic          [              1:0] win_en,
    input logic          [              1:0] win_we,
    input logic                              release_half,
    input logic                              engine_idle,
    input logic                              engine_output,
    input logic          [     FitIterW-1:0] round,
    input logic          [     FitIterW-1:0] rounds,
    input logic                              round_rd_en,
    input logic          [        IonIdxW:0] round_rd_addr,
    input logic                              round_start,
    input logic                              solve_sys_valid,
    input logic                              solve_queue_ready,
    input logic          [              1:0] solve_queue_count,
    input logic                              solve_queue_pop,
    input logic                              solve_entry_early,
    input logic          [              6:0] solve_stages_busy,
    input logic                              rows_issuing,
    input logic          [    TmplSizeW-1:0] rows_size,
    input logic                              solve_busy,
    // Neighbour store and its sets
    input logic          [              3:0] set_busy,
    input logic          [              3:0] set_taken,
    input logic                              par_rd_en,
    input logic          [              1:0] par_rd_set,
    input logic                              col_rd_en,
    input logic          [              1:0] col_rd_set,
    input logic                              par_wr_en,
    input logic          [              1:0] par_wr_set,
    input logic                              col_wr_en,
    input logic          [              1:0] col_wr_set,
    input logic                              own_fx_wr_en,
    input logic          [              1:0] own_fx_wr_set,
    input logic                              own_agx_wr_en,
    input logic          [              1:0] own_agx_wr_set,
    // Width rounds
    input logic                              width,
    input logic          [MotionRoundsW-1:0] width_round,
    input logic          [MotionRoundsW-1:0] widths,
    input logic          [   MaxSpecies-1:0] motion_enable,
    input logic          [      IonCntW-1:0] estimated_count,
    input logic                              round_wr_en,
    input logic          [      MaxIons-1:0] position_converged,
    input logic          [      MaxIons-1:0] position_clipped,
    input logic                              width_wr_en,
    input logic                              width_wr_parity,
    input logic                              width_rd_en,
    input logic                              out_rd_en,
    input logic          [      IonIdxW-1:0] out_rd_ion,
    input logic          [      MaxIons-1:0] estimated,
    input logic          [      IonIdxW-1:0] upd_ion,
    input logic          [         VarW-1:0] upd_square_x,
    input logic          [         VarW-1:0] upd_square_y,
    input logic                              species_pass,
    input logic          [      IonIdxW-1:0] width_table_wr_ion,
    input logic                              out_bypass,
    input logic          [         VarW-1:0] out_square_x,
    input logic          [         VarW-1:0] out_square_y,
    // Output queue, pushed against its count
    input logic                              out_push,
    input logic                              out_push_ready,
    // Ion beats pushed, with the round-table position read for each
    input logic                              out_item_push,
    input logic          [         PosW-1:0] out_item_x,
    input logic          [         PosW-1:0] out_item_y,
    input logic signed   [      FitPosW-1:0] out_fit_x,
    input logic signed   [      FitPosW-1:0] out_fit_y
);

  logic             beat_accept;
  logic             in_frame_q;
  logic             aborted_frame;
  logic [IonCntW:0] items_q;
  logic [ PosW-1:0] max_x;
  logic [ PosW-1:0] max_y;

  assign beat_accept = fit_track_valid && fit_track_ready;
  assign aborted_frame = fit_track_beat.ctx.status.aborted;
  assign max_x = PosW'(fit_track_beat.ctx.cfg.win_width - 1'b1) << PosFracW;
  assign max_y = PosW'(fit_track_beat.ctx.cfg.win_height - 1'b1) << PosFracW;

  // Output beat holds until taken
  a_track_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_track_valid && !fit_track_ready |=> fit_track_valid && $stable(
      fit_track_beat
  ))
  else $error("pxt_fitter_chk: ion beat changed before ready");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {match_fit_ready, fit_track_valid}
  ))
  else $error("pxt_fitter_chk: X on a control output");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) fit_track_valid |-> !$isunknown(
      fit_track_beat
  ))
  else $error("pxt_fitter_chk: X on an ion beat");

  // Fitted positions lie inside the frame window
  a_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_track_valid && fit_track_beat.kind == BeatItem |->
      fit_track_beat.ion.x <= max_x && fit_track_beat.ion.y <= max_y &&
      !fit_track_beat.ion.flags.unfitted)
  else
    $error(
        "pxt_fitter_chk: ion at (%0d, %0d) outside the window",
        fit_track_beat.ion.x,
        fit_track_beat.ion.y
    );

  // Solver results arrive only inside a round, at most one per ion of the
  // round (the estimated ions in a width round)
  a_update_in_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid |-> engine_in_round && engine_updates < engine_count)
  else $error("pxt_fitter_chk: solver result outside a round or beyond the ion count");

  // The solver's queue never refuses a system, and a round starts only on an
  // idle solver, whose entry period restarts with it
  a_solve_queue :
  assert property (@(posedge clk) disable iff (!rst_n) solve_sys_valid |-> solve_queue_ready)
  else $error("pxt_fitter_chk: solver queue full when a system arrived");

  a_solve_idle :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> !solve_busy)
  else $error("pxt_fitter_chk: round started while the solver was busy");

  // The row pipeline sends no two systems within five cycles while every
  // window it issues has five rows or more, and the solver takes one on the
  // first cycle of every five, so the queue holds at most one (proved by
  // pxt_cover_fit_rows and pxt_cover_fit_queue)
  localparam int unsigned SolvePeriod = 5;

  logic [SolvePeriod-2:0] sys_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_seen_q <= '0;
    end else begin
      sys_seen_q <= {sys_seen_q[SolvePeriod-3:0], solve_sys_valid};
    end
  end

  a_rows_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_issuing |-> rows_size >= TmplSizeW'(SolvePeriod))
  else $error("pxt_fitter_chk: window rows issued at template size %0d", rows_size);

  a_sys_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) solve_sys_valid |-> sys_seen_q == '0)
  else $error("pxt_fitter_chk: two systems within %0d cycles", SolvePeriod);

  a_solve_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) solve_queue_count <= 2'd1)
  else $error("pxt_fitter_chk: %0d systems in the solver queue", solve_queue_count);

  // The row pipeline reads only a set that it has taken, and the column
  // factor unit writes only a set that it holds and the pipeline has not
  // taken, so no word of the store is read and written in one cycle
  a_store_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!par_rd_en || (set_busy[par_rd_set] && set_taken[par_rd_set])) &&
      (!col_rd_en || (set_busy[col_rd_set] && set_taken[col_rd_set])))
  else $error("pxt_fitter_chk: neighbour store read from a set not taken");

  a_store_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!par_wr_en || (set_busy[par_wr_set] && !set_taken[par_wr_set])) &&
      (!col_wr_en || (set_busy[col_wr_set] && !set_taken[col_wr_set])) &&
      (!own_fx_wr_en || (set_busy[own_fx_wr_set] && !set_taken[own_fx_wr_set])) &&
      (!own_agx_wr_en || (set_busy[own_agx_wr_set] && !set_taken[own_agx_wr_set])))
  else $error("pxt_fitter_chk: neighbour store written into a set in use");

  // Each frame: one SOF, at most 64 ions (none when aborted), one EOF
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      items_q    <= '0;
    end else if (beat_accept) begin
      case (fit_track_beat.kind)
        BeatSof: begin
          if (in_frame_q) begin
            $error("pxt_fitter_chk: SOF beat inside a frame");
          end
          in_frame_q <= 1'b1;
          items_q    <= '0;
        end
        BeatItem: begin
          if (!in_frame_q) begin
            $error("pxt_fitter_chk: ion beat outside a frame");
          end
          if (items_q >= (IonCntW + 1)'(MaxIons)) begin
            $error("pxt_fitter_chk: more than %0d ions in a frame", MaxIons);
          end
          items_q <= items_q + 1'b1;
        end
        BeatEof: begin
          if (!in_frame_q) begin
            $error("pxt_fitter_chk: EOF beat outside a frame");
          end
          if (aborted_frame && items_q != '0) begin
            $error("pxt_fitter_chk: aborted frame with %0d ions", items_q);
          end
          in_frame_q <= 1'b0;
        end
        default: $error("pxt_fitter_chk: unknown beat kind");
      endcase
    end
  end

  // Formal properties
  a_fit_half_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine_idle || half_full[fit_half]) &&
      (!(half_full[0] && half_full[1]) || fill_half == fit_half) &&
      (!half_full[!fit_half] || half_full[fit_half]))
  else $error("pxt_fitter_chk: window halves out of turn");

  for (genvar h = 0; h < 2; h++) begin : g_half
    a_half_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        win_en[h] && win_we[h] |-> half_filling[h] && fill_half == 1'(h))
    else $error("pxt_fitter_chk: window row written into half %0d, which is not filling", h);

    a_half_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        half_full[h] && !(release_half && fit_half == 1'(h)) |=> half_full[h])
    else $error("pxt_fitter_chk: full window half %0d emptied before its EOF beat left", h);
  end

  a_half_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_half |-> engine_output && half_full[fit_half])
  else $error("pxt_fitter_chk: window half released outside the output");

  // The width rounds read the table of the last position round and write
  // none
  a_round_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_rd_en |-> (engine_output ? round_rd_addr[IonIdxW] == round[0] && round == rounds :
      width ? round_rd_addr[IonIdxW] == round[0] && round == rounds :
      round_rd_addr[IonIdxW] == !round[0]) &&
      !(round_wr_en && round_rd_addr[IonIdxW] == round[0]))
  else $error("pxt_fitter_chk: round table read from the round being written");

  // Width rounds change no position and no position flag
  a_width_positions :
  assert property (@(posedge clk) disable iff (!rst_n) (width |-> !round_wr_en) and(width && $past(
      width
  ) |-> $stable(
      position_converged
  ) && $stable(
      position_clipped
  )))
  else $error("pxt_fitter_chk: a width round changed a position or its flags");

  // An ion is estimated exactly when its frame has width rounds and its
  // species the estimator, and its motion fields are zero otherwise
  logic beat_ion;
  logic motion_on;

  assign beat_ion  = fit_track_valid && fit_track_beat.kind == BeatItem;
  assign motion_on = widths != '0 && motion_enable[fit_track_beat.ion.species];

  a_motion_estimated :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_ion |-> fit_track_beat.ion.motion.flags.estimated == motion_on)
  else
    $error(
        "pxt_fitter_chk: estimated flag %0d for species %0d at %0d width rounds",
        fit_track_beat.ion.motion.flags.estimated,
        fit_track_beat.ion.species,
        widths
    );

  a_motion_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_ion && !fit_track_beat.ion.motion.flags.estimated |-> fit_track_beat.ion.motion == '0)
  else $error("pxt_fitter_chk: motion fields set on an ion not estimated");

  // Every width-table read of round w comes after the last write of round
  // w - 1, whose inverse widths leave their pipeline after the update
  logic [1:0][IonCntW-1:0] width_writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_writes_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (round_start && width && width_round[0] == 1'(p)) begin
          width_writes_q[p] <= '0;
        end else if (width_wr_en && width_wr_parity == 1'(p)) begin
          width_writes_q[p] <= width_writes_q[p] + 1'b1;
        end
      end
    end
  end

  a_width_table_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      width_rd_en && !out_rd_en |->
      width_round > MotionRoundsW'(1) && width_writes_q[!width_round[0]] == estimated_count)
  else $error("pxt_fitter_chk: width table read before round %0d was written", width_round - 1);

  // Keep the species pass apart from width updates
  // The pass and a width-round update share the reciprocal square roots, and
  // the pass wins, so an update that met it would never reach the width table.
  a_species_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      species_pass |-> !(upd_valid && width_round != '0))
  else $error("pxt_fitter_chk: width-round update of ion %0d met the species pass",
           $sampled(upd_ion));

  // Record each ion's last width-round update and its pending table write
  logic [MaxIons-1:0]           width_updated_q;
  logic [MaxIons-1:0]           width_pending_q;
  logic [MaxIons-1:0][VarW-1:0] width_square_x_q;
  logic [MaxIons-1:0][VarW-1:0] width_square_y_q;
  logic                         out_check_q;
  logic                         out_pending_q;
  logic [IonIdxW-1:0]           out_ion_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_updated_q  <= '0;
      width_pending_q  <= '0;
      width_square_x_q <= '0;
      width_square_y_q <= '0;
      out_check_q      <= 1'b0;
      out_pending_q    <= 1'b0;
      out_ion_q        <= '0;
    end else begin
      if (round_start && !width) begin
        width_updated_q <= '0;
      end
      if (width_wr_en) begin
        width_pending_q[width_table_wr_ion] <= 1'b0;
      end
      if (upd_valid && width_round != '0) begin
        width_updated_q[upd_ion]  <= 1'b1;
        width_pending_q[upd_ion]  <= 1'b1;
        width_square_x_q[upd_ion] <= upd_square_x;
        width_square_y_q[upd_ion] <= upd_square_y;
      end
      out_check_q   <= out_rd_en && estimated[out_rd_ion];
      out_pending_q <= out_rd_en && estimated[out_rd_ion] && width_pending_q[out_rd_ion];
      out_ion_q     <= out_rd_ion;
    end
  end

  // Write the width table exactly RsqrtStages cycles after each width-round
  // update, the depth of the pending updates that serve early output reads
  logic [RsqrtStages-1:0]              width_update_q;
  logic [RsqrtStages-1:0][IonIdxW-1:0] width_update_ion_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_update_q     <= '0;
      width_update_ion_q <= '0;
    end else begin
      width_update_q     <= {width_update_q[RsqrtStages-2:0], upd_valid && width_round != '0};
      width_update_ion_q <= {width_update_ion_q[RsqrtStages-2:0], upd_ion};
    end
  end

  a_width_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      width_wr_en == width_update_q[RsqrtStages-1] &&
      (!width_wr_en || width_table_wr_ion == width_update_ion_q[RsqrtStages-1]))
  else $error("pxt_fitter_chk: width-table write not %0d cycles after its update", RsqrtStages);

  // Keep the estimate mask and its count known from reset
  a_estimated_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({estimated, estimated_count}))
  else $error("pxt_fitter_chk: estimate mask or its count unknown");

  // Serve a read of a pending table write from the bypass register
  // A read in the cycle of the write does not see the new entry, so the write
  // counts as pending until the cycle after it.
  a_out_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) out_pending_q |-> out_bypass)
  else $error("pxt_fitter_chk: output read of ion %0d before its width-table write",
           $sampled(out_ion_q));

  // Give the output the squared widths of each ion's last update
  a_out_widths :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_check_q |-> width_updated_q[out_ion_q] &&
      out_square_x == width_square_x_q[out_ion_q] && out_square_y == width_square_y_q[out_ion_q])
  else
    $error(
        "pxt_fitter_chk: ion %0d output with squared widths %h %h, last update %h %h",
        $sampled(out_ion_q),
        $sampled(out_square_x),
        $sampled(out_square_y),
        $sampled(width_square_x_q[out_ion_q]),
        $sampled(width_square_y_q[out_ion_q])
    );

  // Accept every push into the output queue
  // Reads are issued against the queue count, and in_ready is left unused.
  a_out_push :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("pxt_fitter_chk: output queue refused a beat");

  // Round each fitted position to Q10.8, x = floor(256 x(R) + 1/2)
  localparam int unsigned ToOut = FitPosFrac - PosFracW;

  logic signed [FitPosW:0] round_x;
  logic signed [FitPosW:0] round_y;

  assign round_x = ((FitPosW + 1)'(out_fit_x) + (FitPosW + 1)'(1 << (ToOut - 1))) >>> ToOut;
  assign round_y = ((FitPosW + 1)'(out_fit_y) + (FitPosW + 1)'(1 << (ToOut - 1))) >>> ToOut;

  a_out_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_item_push |-> out_item_x == PosW'(round_x) && out_item_y == PosW'(round_y))
  else
    $error(
        "pxt_fitter_chk: ion at (%0d, %0d) from fitted (%0d, %0d)",
        out_item_x,
        out_item_y,
        out_fit_x,
        out_fit_y
    );

  // Frame order through the window halves
  logic                      frame_in;
  logic [1:0]                order_count_q;
  logic [1:0][FrameNumW-1:0] order_frame_q;
  logic [1:0]                full_count;

  assign frame_in = match_fit_valid && match_fit_ready && match_fit_beat.kind == BeatEof &&
      half_filling[fill_half];
  assign full_count = 2'(half_full[0]) + 2'(half_full[1]);

  // Queue the frame number of every frame that fills a half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      order_frame_q <= '0;
    end else begin
      order_count_q <= order_count_q + 2'(frame_in) - 2'(release_half);
      if (release_half) begin
        order_frame_q[0] <= order_frame_q[1];
      end
      if (frame_in) begin
        order_frame_q[1'(order_count_q-2'(release_half))] <= match_fit_beat.ctx.frame_num;
      end
    end
  end

  a_half_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      (half_full[fit_half] || fill_half == fit_half) &&
      (fill_half != fit_half || !half_full[fit_half] || half_full[!fit_half]) &&
      !half_filling[!fill_half] && (half_empty | half_filling | half_full) == 2'b11)
  else $error("pxt_fitter_chk: window half states out of turn");

  a_frames_held :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q == full_count)
  else
    $error(
        "pxt_fitter_chk: %0d frames completed and not sent, %0d halves full",
        order_count_q,
        full_count
    );

  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_half |-> order_count_q != '0 && fit_track_beat.kind == BeatEof &&
      fit_track_beat.ctx.frame_num == order_frame_q[0])
  else
    $error(
        "pxt_fitter_chk: EOF beat of frame %0d left, frame %0d was next",
        fit_track_beat.ctx.frame_num,
        order_frame_q[0]
    );

  a_output_rounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_output |-> engine_count == '0 || round == rounds)
  else $error("pxt_fitter_chk: output at round %0d of %0d", round, rounds);

  // Solver systems taken and answered
  logic [7:0] solve_taken_q;
  logic [7:0] solve_updated_q;
  logic [7:0] solve_in_flight;

  assign solve_in_flight = 8'(solve_stages_busy) + 8'(solve_queue_count) + 8'(upd_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_taken_q   <= '0;
      solve_updated_q <= '0;
    end else begin
      if (solve_sys_valid && solve_queue_ready) begin
        solve_taken_q <= solve_taken_q + 1'b1;
      end
      if (upd_valid) begin
        solve_updated_q <= solve_updated_q + 1'b1;
      end
    end
  end

  // The queue pops only when no system entered the solver in the last four cycles
  a_solve_pop_period :
  assert property (@(posedge clk) disable iff (!rst_n) solve_queue_pop |-> !solve_entry_early)
  else $error("pxt_fitter_chk: solver queue popped inside a period");

  a_solve_systems :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_taken_q - solve_updated_q == solve_in_flight)
  else
    $error(
        "pxt_fitter_chk: %0d systems taken, %0d answered, %0d in flight",
        solve_taken_q,
        solve_updated_q,
        solve_in_flight
    );

endmodule
