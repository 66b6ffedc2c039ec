// Rotating-mode angle, lock rule and turn passes

module pxt_track_rotate
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             rot_start,
    input  logic                             rot_acquire,
    input  logic             [FrameNumW-1:0] rot_frame_num,
    input  logic signed      [   AngleW-1:0] rot_step,
    input  logic                             rot_step_changed,
    input  logic             [  CenterW-1:0] rot_center_x,
    input  logic             [  CenterW-1:0] rot_center_y,
    input  logic             [  OriginW-1:0] rot_win_x0,
    input  logic             [  OriginW-1:0] rot_win_y0,
    input  pxt_rot_live_t                    rot_live,
    input  logic             [  IonCntW-1:0] rot_sites,
    input  logic             [  IonCntW-1:0] rot_ions,
    input  pxt_track_pos_t   [  MaxIons-1:0] rot_track_pos,
    input  pxt_track_state_t [  MaxIons-1:0] rot_track_state,
    input  pxt_track_ion_t   [  MaxIons-1:0] rot_ion,
    input  logic                             rot_match_valid,
    input  pxt_match_t                       rot_match,
    output logic                             rot_predict_done,
    output logic                             rot_update_start,
    output logic                             rot_replay_valid,
    output pxt_match_t                       rot_replay,
    output logic                             rot_reject,
    input  logic                             rot_out_start,
    input  logic             [  IonCntW-1:0] rot_out_sites,
    output logic                             rot_out_done,
    output logic                             rot_lab_write,
    output logic             [  IonIdxW-1:0] rot_lab_idx,
    output pxt_track_pos_t                   rot_lab_pos,
    output pxt_track_pos_t   [  MaxIons-1:0] rot_turned,
    output logic                             rot_pending_clear,
    output logic                             rot_event_valid,
    output pxt_event_t                       rot_event,
    output logic                             rot_count_coasted,
    output logic                             rot_count_rejected,
    output logic                             rot_count_lost,
    output logic             [   AngleW-1:0] rot_angle,
    output logic signed      [   AngleW-1:0] rot_rate,
    output pxt_rot_word0_t                   rot_word0,
    output pxt_rot_word1_t                   rot_word1
);

  localparam int unsigned HalfW = AngleW / 2;
  localparam int unsigned RateProdW = AngleW + RotGainW + 1;
  localparam logic signed [RateProdW-1:0] GainHalf = RateProdW'(1 << (RotGainW - 1));
  localparam int unsigned DeltaLowW = AngleW / 2;
  localparam int unsigned GainLowW = RotGainW + DeltaLowW;
  localparam int unsigned GainHighW = RotGainW + AngleW - DeltaLowW + 1;
  localparam logic signed [TrigW-1:0] TrigOne = TrigW'(1 << TrigFrac);
  localparam logic [RotRejectW-1:0] RejectMax = '1;

  // The k * omega step drops the product of the upper halves, which is only
  // a whole turn when the halves split the angle evenly
  if (2 * HalfW != AngleW) begin : g_bad_angle_halves
    $error("pxt_track_rotate: halves of %0d bits do not split an angle of %0d bits", HalfW, AngleW);
  end

  typedef enum logic [4:0] {
    RIdle,
    RProduct,
    RStep,
    RPredictAngle,
    RPredictTrig,
    RPredict,
    RMatch,
    RDecide,
    RVector,
    RResidual,
    RJudge,
    RRate,
    RRateAdd,
    RNextAngle,
    RTheta,
    RBackStart,
    RBack,
    RReplay,
    ROut,
    RLab,
    RNext
  } pxt_track_rot_state_e;

  typedef struct packed {
    logic               matched;
    logic [IonIdxW-1:0] ion;
  } pxt_track_hold_t;

  pxt_track_rot_state_e                  state_q;

  // Rotation state across frames
  logic                 [    AngleW-1:0] theta_q;
  logic signed          [    AngleW-1:0] omega_q;
  logic                 [ FrameNumW-1:0] last_frame_q;
  logic                 [RotRejectW-1:0] rejects_q;
  logic                                  locked_q;
  logic                                  pending_q;

  // Frame in progress
  logic                                  acquire_q;
  logic                 [   IonCntW-1:0] sites_q;
  logic                 [   IonCntW-1:0] ions_q;
  pxt_rot_live_t                         live_q;
  logic                 [ FrameNumW-1:0] frame_num_q;
  logic signed          [RotOffsetW-1:0] off_x_q;
  logic signed          [RotOffsetW-1:0] off_y_q;
  logic                 [ FrameNumW-1:0] k_q;
  logic signed          [    AngleW-1:0] omega_frame_q;
  logic                 [    AngleW-1:0] step_low_q;
  logic                 [     HalfW-1:0] step_high_q;
  logic                 [    AngleW-1:0] step_q;
  logic                 [    AngleW-1:0] theta_p_q;
  logic                 [    AngleW-1:0] theta_new_q;
  logic                 [    AngleW-1:0] next_angle_q;
  logic                 [  GainLowW-1:0] gain_low_q;
  logic signed          [ GainHighW-1:0] gain_high_q;
  logic signed          [     TrigW-1:0] sin_q;
  logic signed          [     TrigW-1:0] cos_q;
  logic                 [   IonCntW-1:0] used_q;
  logic signed          [    AngleW-1:0] delta_q;
  logic                 [   RotResW-1:0] residual_q;
  logic                                  residual_ok_q;
  logic                                  delta_over_q;
  logic signed          [    AngleW-1:0] rate_step_q;
  logic                                  coast_q;
  pxt_rot_status_t                       status_q;

  // Match beats held for the update
  pxt_track_hold_t      [   MaxIons-1:0] hold_q;
  logic                                  last_seen_q;
  logic                 [   IonCntW-1:0] replay_next_q;
  logic                                  replay_active_q;
  logic                                  replay_valid_q;
  pxt_match_t                            replay_q;

  // Output passes
  logic                                  out_wanted_q;
  logic                 [   IonCntW-1:0] out_sites_q;
  logic                                  next_run_q;
  logic                                  next_ready_q;

  // Pass engine
  logic                                  pass_start;
  pxt_track_pass_e                       pass_kind;
  logic                 [   IonCntW-1:0] pass_count;
  logic                                  pass_settle_q;
  logic                                  pass_idle;
  logic                                  pass_issuing;
  logic                                  pass_beat_valid;

  // Arithmetic units
  logic                                  cordic_start_q;
  logic                                  cordic_vector_q;
  logic                 [    AngleW-1:0] cordic_angle_q;
  // The sequence starts a run only after the last one is done
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  cordic_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  cordic_done;
  logic signed          [     TrigW-1:0] cordic_sin;
  logic signed          [     TrigW-1:0] cordic_cos;
  logic signed          [    AngleW-1:0] cordic_delta;
  logic                 [   RotMagW-1:0] cordic_mag;
  logic                                  sums_valid;
  logic signed          [    QFineW-1:0] sums_qx;
  logic signed          [    QFineW-1:0] sums_qy;
  logic signed          [ TrackPosW-1:0] sums_mx;
  logic signed          [ TrackPosW-1:0] sums_my;
  // The squared sums stay inside the sums unit for the residual
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_track_rot_sums_t                   sums;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  sums_busy;
  logic                                  resid_start_q;
  logic                                  resid_done;
  logic                 [   RotResW-1:0] resid_value;
  logic                                  resid_ok;

  logic                                  too_few;
  logic                 [    AngleW-1:0] delta_size;
  logic                                  accept;
  logic                                  lost;
  logic                 [RotRejectW-1:0] rejects_next;
  logic                                  event_valid_q;
  pxt_event_t                            event_q;
  logic                                  coasted_q;
  logic                                  rejected_q;
  logic                                  lost_q;
  logic                                  predict_done_q;
  logic                                  update_start_q;
  logic                                  reject_q;
  logic                                  out_done_q;

  assign too_few = (sums.n < live_q.min_tracks) || ({sums.n, 1'b0} < {1'b0, sites_q});
  assign delta_size = delta_q[AngleW-1] ? AngleW'(-delta_q) : AngleW'(delta_q);
  assign accept = !delta_over_q && residual_ok_q;
  assign rejects_next = (rejects_q == RejectMax) ? RejectMax : rejects_q + 1'b1;
  assign lost = (rejects_next >= live_q.coast);
  assign pass_beat_valid = rot_match_valid && (state_q == RMatch) && (sites_q != '0);

  // Frame sequence of rotating mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= RIdle;
      theta_q         <= '0;
      omega_q         <= '0;
      last_frame_q    <= '0;
      rejects_q       <= '0;
      locked_q        <= 1'b0;
      pending_q       <= 1'b0;
      acquire_q       <= 1'b0;
      sites_q         <= '0;
      ions_q          <= '0;
      live_q          <= '0;
      frame_num_q     <= '0;
      off_x_q         <= '0;
      off_y_q         <= '0;
      k_q             <= '0;
      omega_frame_q   <= '0;
      theta_p_q       <= '0;
      theta_new_q     <= '0;
      next_angle_q    <= '0;
      sin_q           <= '0;
      cos_q           <= '0;
      used_q          <= '0;
      delta_q         <= '0;
      residual_q      <= '0;
      residual_ok_q   <= 1'b0;
      delta_over_q    <= 1'b0;
      rate_step_q     <= '0;
      coast_q         <= 1'b0;
      status_q        <= '0;
      last_seen_q     <= 1'b0;
      replay_next_q   <= '0;
      replay_active_q <= 1'b0;
      out_wanted_q    <= 1'b0;
      out_sites_q     <= '0;
      next_run_q      <= 1'b0;
      next_ready_q    <= 1'b0;
      pass_settle_q   <= 1'b0;
      cordic_start_q  <= 1'b0;
      cordic_vector_q <= 1'b0;
      cordic_angle_q  <= '0;
      resid_start_q   <= 1'b0;
      event_valid_q   <= 1'b0;
      event_q         <= '0;
      coasted_q       <= 1'b0;
      rejected_q      <= 1'b0;
      lost_q          <= 1'b0;
      predict_done_q  <= 1'b0;
      update_start_q  <= 1'b0;
      reject_q        <= 1'b0;
      out_done_q      <= 1'b0;
    end else begin
      cordic_start_q <= 1'b0;
      resid_start_q  <= 1'b0;
      event_valid_q  <= 1'b0;
      coasted_q      <= 1'b0;
      rejected_q     <= 1'b0;
      lost_q         <= 1'b0;
      predict_done_q <= 1'b0;
      update_start_q <= 1'b0;
      reject_q       <= 1'b0;
      out_done_q     <= 1'b0;
      pass_settle_q  <= pass_start;

      if (rot_out_start) begin
        out_wanted_q <= 1'b1;
        out_sites_q  <= rot_out_sites;
      end
      if (cordic_done && next_run_q) begin
        next_ready_q <= 1'b1;
      end

      case (state_q)
        RIdle: begin
          if (rot_start) begin
            acquire_q     <= rot_acquire;
            sites_q       <= rot_sites;
            ions_q        <= rot_ions;
            live_q        <= rot_live;
            frame_num_q   <= rot_frame_num;
            off_x_q       <= RotOffsetW'(rot_center_x) - RotOffsetW'({rot_win_x0, 8'h00});
            off_y_q       <= RotOffsetW'(rot_center_y) - RotOffsetW'({rot_win_y0, 8'h00});
            k_q           <= rot_acquire ? '0 : rot_frame_num - last_frame_q;
            last_frame_q  <= rot_frame_num;
            omega_frame_q <= (rot_acquire || rot_step_changed) ? rot_step : omega_q;
            theta_p_q     <= '0;
            used_q        <= '0;
            delta_q       <= '0;
            residual_q    <= '0;
            residual_ok_q <= 1'b0;
            delta_over_q  <= 1'b0;
            coast_q       <= 1'b0;
            status_q      <= '0;
            last_seen_q   <= 1'b0;
            out_wanted_q  <= 1'b0;
            next_run_q    <= 1'b0;
            next_ready_q  <= 1'b0;
            if (rot_acquire) begin
              // An angle of 0 turns exactly, so the CORDIC is not asked
              sin_q          <= '0;
              cos_q          <= TrigOne;
              predict_done_q <= 1'b1;
              state_q        <= RMatch;
            end else begin
              state_q <= RProduct;
            end
          end
        end

        // theta_p = theta + k * omega, the product in two halves of k
        RProduct: begin
          state_q <= RStep;
        end

        RStep: begin
          state_q <= RPredictAngle;
        end

        RPredictAngle: begin
          theta_p_q       <= theta_q + step_q;
          cordic_angle_q  <= theta_q + step_q;
          cordic_vector_q <= 1'b0;
          cordic_start_q  <= 1'b1;
          state_q         <= RPredictTrig;
        end

        RPredictTrig: begin
          if (cordic_done) begin
            sin_q   <= cordic_sin;
            cos_q   <= cordic_cos;
            state_q <= RPredict;
          end
        end

        RPredict: begin
          if (!pass_start && !pass_settle_q && pass_idle) begin
            predict_done_q <= 1'b1;
            state_q        <= RMatch;
          end
        end

        // Hold the beats, sum the matched sites
        RMatch: begin
          if (rot_match_valid && rot_match.last) begin
            last_seen_q <= 1'b1;
          end
          if (last_seen_q && pass_idle && !sums_busy && !sums_valid) begin
            state_q <= RDecide;
          end
        end

        RDecide: begin
          used_q <= acquire_q ? '0 : sums.n;
          if (acquire_q || too_few) begin
            coast_q <= !acquire_q;
            state_q <= RJudge;
          end else begin
            cordic_vector_q <= 1'b1;
            cordic_start_q  <= 1'b1;
            state_q         <= RVector;
          end
        end

        RVector: begin
          if (cordic_done) begin
            delta_q       <= cordic_delta;
            resid_start_q <= 1'b1;
            state_q       <= RResidual;
          end
        end

        RResidual: begin
          if (resid_done) begin
            residual_q    <= resid_value;
            residual_ok_q <= resid_ok;
            state_q       <= RJudge;
          end
          delta_over_q <= (delta_size > {1'b0, live_q.limit});
        end

        // Lock rule
        RJudge: begin
          if (acquire_q) begin
            status_q.acquired <= 1'b1;
            theta_q           <= '0;
            omega_q           <= omega_frame_q;
            rejects_q         <= '0;
            locked_q          <= 1'b0;
            pending_q         <= 1'b0;
            state_q           <= RNextAngle;
          end else if (coast_q) begin
            status_q.coasted <= 1'b1;
            coasted_q        <= 1'b1;
            theta_q          <= theta_p_q;
            omega_q          <= omega_frame_q;
            state_q          <= RNextAngle;
          end else if (accept) begin
            status_q.accepted <= 1'b1;
            status_q.locked   <= !locked_q;
            theta_new_q       <= theta_p_q + delta_q;
            gain_low_q        <= live_q.gain * delta_q[DeltaLowW-1:0];
            gain_high_q       <= signed'({1'b0, live_q.gain}) * signed'(delta_q[AngleW-1:DeltaLowW]);
            rejects_q         <= '0;
            locked_q          <= 1'b1;
            if (!locked_q) begin
              event_valid_q     <= 1'b1;
              event_q.kind      <= EvRotation;
              event_q.merged    <= '0;
              event_q.payload   <= EvPayloadW'(1 << EvRotLocked);
              event_q.frame_num <= frame_num_q;
            end
            state_q <= RRate;
          end else begin
            status_q.rejected <= 1'b1;
            status_q.lost     <= lost;
            rejected_q        <= 1'b1;
            theta_q           <= theta_p_q;
            omega_q           <= omega_frame_q;
            rejects_q         <= lost ? '0 : rejects_next;
            if (lost) begin
              pending_q         <= 1'b1;
              lost_q            <= 1'b1;
              event_valid_q     <= 1'b1;
              event_q.kind      <= EvRotation;
              event_q.merged    <= '0;
              event_q.payload   <= EvPayloadW'(1 << EvRotLost);
              event_q.frame_num <= frame_num_q;
            end
            state_q <= RNextAngle;
          end
        end

        // omega + ((ROT_GAIN * delta + 128) >>> 8), rounded and added in two steps
        RRate: begin
          rate_step_q <= AngleW'(((RateProdW'(gain_high_q) <<< DeltaLowW) +
                                  RateProdW'(signed'({1'b0, gain_low_q})) + GainHalf) >>> RotGainW);
          state_q     <= RRateAdd;
        end

        RRateAdd: begin
          theta_q <= theta_new_q;
          omega_q <= omega_frame_q + rate_step_q;
          state_q <= RNextAngle;
        end

        // Sine and cosine of the final angle when it moved
        RNextAngle: begin
          next_angle_q <= theta_q + omega_q;
          if (status_q.accepted && theta_q != theta_p_q) begin
            cordic_angle_q  <= theta_q;
            cordic_vector_q <= 1'b0;
            cordic_start_q  <= 1'b1;
            state_q         <= RTheta;
          end else begin
            state_q <= RBackStart;
          end
        end

        RTheta: begin
          if (cordic_done) begin
            sin_q   <= cordic_sin;
            cos_q   <= cordic_cos;
            state_q <= RBackStart;
          end
        end

        // Next frame's angle runs beside the turn back
        RBackStart: begin
          cordic_angle_q  <= next_angle_q;
          cordic_vector_q <= 1'b0;
          cordic_start_q  <= 1'b1;
          next_run_q      <= 1'b1;
          if (status_q.rejected) begin
            reject_q <= 1'b1;
            state_q  <= ROut;
          end else begin
            state_q <= RBack;
          end
        end

        RBack: begin
          if (!pass_start && !pass_settle_q && pass_idle) begin
            update_start_q  <= 1'b1;
            replay_active_q <= 1'b1;
            replay_next_q   <= '0;
            state_q         <= RReplay;
          end
        end

        // Replay the held beats into the update
        RReplay: begin
          replay_next_q <= replay_next_q + 1'b1;
          if (replay_next_q + 1'b1 >= sites_q) begin
            replay_active_q <= 1'b0;
            state_q         <= ROut;
          end
        end

        ROut: begin
          if (out_wanted_q && next_ready_q) begin
            state_q <= RLab;
          end
        end

        RLab: begin
          if (!pass_settle_q && !pass_issuing) begin
            state_q <= RNext;
          end
        end

        RNext: begin
          if (!pass_start && !pass_settle_q && pass_idle) begin
            out_wanted_q <= 1'b0;
            out_done_q   <= 1'b1;
            state_q      <= RIdle;
          end
        end

        default: begin
          state_q <= RIdle;
        end
      endcase
    end
  end

  // Step of the prediction: the low 24 bits of k * omega
  always_ff @(posedge clk) begin
    if (state_q == RProduct) begin
      step_low_q  <= AngleW'(k_q[HalfW-1:0] * $unsigned(omega_frame_q));
      step_high_q <= HalfW'(k_q[AngleW-1:HalfW] * $unsigned(omega_frame_q[HalfW-1:0]));
    end
    if (state_q == RStep) begin
      step_q <= step_low_q + {step_high_q, {HalfW{1'b0}}};
    end
  end

  // Hold the match beats by site
  always_ff @(posedge clk) begin
    if (pass_beat_valid) begin
      hold_q[rot_match.site].matched <= rot_match.matched;
      hold_q[rot_match.site].ion     <= rot_match.ion;
    end
  end

  // Registered replay beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
      replay_q       <= '0;
    end else begin
      replay_valid_q <= replay_active_q;
      if (replay_active_q) begin
        replay_q.site    <= IonIdxW'(replay_next_q);
        replay_q.matched <= (sites_q != '0) && hold_q[IonIdxW'(replay_next_q)].matched;
        replay_q.ion     <= (sites_q != '0) ? hold_q[IonIdxW'(replay_next_q)].ion : '0;
        replay_q.last    <= (replay_next_q + 1'b1 >= sites_q);
      end
    end
  end

  // Pass starts
  always_comb begin
    pass_start = 1'b0;
    pass_kind  = PassPredict;
    pass_count = sites_q;
    if (state_q == RPredictTrig && cordic_done) begin
      pass_start = 1'b1;
    end
    if (state_q == RBackStart && !status_q.rejected) begin
      pass_start = 1'b1;
      pass_kind  = PassBack;
      pass_count = ions_q;
    end
    if (state_q == ROut && out_wanted_q && next_ready_q) begin
      pass_start = 1'b1;
      pass_kind  = PassLab;
      pass_count = out_sites_q;
    end
    if (state_q == RLab && !pass_settle_q && !pass_issuing) begin
      pass_start = 1'b1;
      pass_kind  = PassNext;
      pass_count = out_sites_q;
    end
  end

  pxt_track_rot_pass u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_start      (pass_start),
      .pass_kind       (pass_kind),
      .pass_count      (pass_count),
      .pass_beat_valid (pass_beat_valid),
      .pass_beat       (rot_match),
      .pass_sin        (sin_q),
      .pass_cos        (cos_q),
      .pass_next_sin   (cordic_sin),
      .pass_next_cos   (cordic_cos),
      .pass_off_x      (off_x_q),
      .pass_off_y      (off_y_q),
      .pass_track_pos  (rot_track_pos),
      .pass_track_state(rot_track_state),
      .pass_ion        (rot_ion),
      .pass_idle       (pass_idle),
      .pass_issuing    (pass_issuing),
      .pass_lab_write  (rot_lab_write),
      .pass_lab_idx    (rot_lab_idx),
      .pass_lab_pos    (rot_lab_pos),
      .pass_turned     (rot_turned),
      .sums_valid      (sums_valid),
      .sums_qx         (sums_qx),
      .sums_qy         (sums_qy),
      .sums_mx         (sums_mx),
      .sums_my         (sums_my)
  );

  pxt_track_rot_sums u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .sums_clear (rot_start),
      .sums_valid (sums_valid),
      .sums_qx    (sums_qx),
      .sums_qy    (sums_qy),
      .sums_mx    (sums_mx),
      .sums_my    (sums_my),
      .sums       (sums),
      .sums_busy  (sums_busy),
      .resid_start(resid_start_q),
      .resid_mag  (cordic_mag),
      .resid_limit(live_q.residual),
      .resid_done (resid_done),
      .resid_value(resid_value),
      .resid_ok   (resid_ok)
  );

  pxt_track_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .cordic_start (cordic_start_q),
      .cordic_vector(cordic_vector_q),
      .cordic_angle (cordic_angle_q),
      .cordic_x     (sums.sd),
      .cordic_y     (sums.sx),
      .cordic_busy  (cordic_busy),
      .cordic_done  (cordic_done),
      .cordic_sin   (cordic_sin),
      .cordic_cos   (cordic_cos),
      .cordic_delta (cordic_delta),
      .cordic_mag   (cordic_mag)
  );

  // Rotation words of the record
  always_comb begin
    rot_word0        = '0;
    rot_word0.theta  = theta_q;
    rot_word0.omega  = omega_q;
    rot_word0.k      = (k_q > FrameNumW'({RotKW{1'b1}})) ? {RotKW{1'b1}} : RotKW'(k_q);
    rot_word0.used   = used_q;
    rot_word1        = '0;
    rot_word1.status = status_q;
    if (status_q.accepted || status_q.rejected) begin
      rot_word1.delta = delta_q;
      rot_word1.residual = (residual_q > RotResW'({RotRecResidualW{1'b1}})) ?
          '1 : RotRecResidualW'(residual_q);
    end
  end

  assign rot_predict_done   = predict_done_q;
  assign rot_update_start   = update_start_q;
  assign rot_replay_valid   = replay_valid_q;
  assign rot_replay         = replay_q;
  assign rot_reject         = reject_q;
  assign rot_out_done       = out_done_q;
  assign rot_pending_clear  = pending_q;
  assign rot_event_valid    = event_valid_q;
  assign rot_event          = event_q;
  assign rot_count_coasted  = coasted_q;
  assign rot_count_rejected = rejected_q;
  assign rot_count_lost     = lost_q;
  assign rot_angle          = theta_q;
  assign rot_rate           = omega_q;

endmodule
