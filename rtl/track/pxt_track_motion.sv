// Micromotion averages and alarms

module pxt_track_motion
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   motion_in_write,
    input  logic                   [  IonIdxW-1:0] motion_in_idx,
    // Only the kind, species, ion and average of a track are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_track_state_t                       motion_in_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   motion_in_done,
    input  pxt_track_attr_t        [  MaxIons-1:0] motion_attr,
    input  pxt_track_motion_live_t                 motion_live,
    input  logic                   [FrameNumW-1:0] motion_frame_num,
    output logic                                   motion_write,
    output logic                   [  IonIdxW-1:0] motion_write_idx,
    output pxt_track_motion_t                      motion_write_avg,
    output logic                                   motion_done,
    output logic                                   track_result_event_valid,
    output pxt_event_t                             track_result_event
);

  localparam int unsigned Stages = 5;
  localparam int unsigned GapW = MeanW + 1;
  localparam int unsigned LimitTripleW = MotionLimitW + 2;
  localparam int unsigned CompareW = LimitTripleW + 1;
  localparam logic [MotionCountW-1:0] CountMax = '1;
  localparam int unsigned CountLengthW = $clog2(MotionCountW + 1);
  localparam int unsigned RisingBit = IonIdxW;

  logic              [      Stages-1:0]              valid_q;
  logic              [      Stages-1:0]              done_q;
  logic              [      Stages-1:0][IonIdxW-1:0] idx_q;

  // Hold the track's ion and its species' parameters (stage 1)
  pxt_motion_est_t                                   est_s1;
  logic                                              present_s1;
  logic                                              on_s1;
  logic              [ MotionRateW-1:0]              rate_s1;
  logic              [MotionLimitW-1:0]              limit_s1;
  pxt_track_motion_t                                 old_s1;

  // Hold the estimate's distance from the mean (stage 2)
  logic signed       [        GapW-1:0]              diff_x_s2;
  logic signed       [        GapW-1:0]              diff_y_s2;
  logic                                              take_s2;
  logic              [ MotionRateW-1:0]              shift_s2;
  logic                                              on_s2;
  logic              [ MotionRateW-1:0]              rate_s2;
  logic              [MotionLimitW-1:0]              limit_s2;
  logic              [LimitTripleW-1:0]              triple_s2;
  pxt_track_motion_t                                 old_s2;

  // Hold the new mean and count (stage 3)
  pxt_track_motion_t                                 avg_s3;
  logic                                              on_s3;
  logic              [ MotionRateW-1:0]              rate_s3;
  logic              [MotionLimitW-1:0]              limit_s3;
  logic              [LimitTripleW-1:0]              triple_s3;

  // Hold the sum of the reported averages (stage 4)
  pxt_track_motion_t                                 avg_s4;
  logic signed       [  MotionSumW-1:0]              sum_s4;
  logic                                              enough_s4;
  logic                                              on_s4;
  logic              [MotionLimitW-1:0]              limit_s4;
  logic              [LimitTripleW-1:0]              triple_s4;

  // Hold the alarm (stage 5)
  logic                                              rise_s4;
  logic                                              fall_s4;
  pxt_track_motion_t                                 avg_s5;
  logic                                              event_valid_s5;
  pxt_event_t                                        event_s5;

  // Step a mean towards its target by 2^-shift of the distance. A shift of 0
  // lands exactly on the target, which starts the average of a new track.
  function automatic logic signed [MeanW-1:0] mean_step(logic signed [MeanW-1:0] mean,
                                                        logic signed [GapW-1:0] diff, logic take,
                                                        logic [MotionRateW-1:0] shift);
    if (!take) begin
      return mean;
    end
    return MeanW'(GapW'(mean) + (diff >>> shift));
  endfunction

  // Give the bit length of a count, 0 for none
  function automatic logic [CountLengthW-1:0] bit_length(logic [MotionCountW-1:0] count);
    logic [CountLengthW-1:0] length;
    length = '0;
    for (int i = 0; i < MotionCountW; i++) begin
      if (count[i]) length = CountLengthW'(i + 1);
    end
    return length;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], motion_in_write};
      done_q  <= {done_q[Stages-2:0], motion_in_done};
    end
  end

  always_ff @(posedge clk) begin
    idx_q <= {idx_q[Stages-2:0], motion_in_idx};
  end

  // Fetch the estimate and the species parameters
  always_ff @(posedge clk) begin
    if (motion_in_write) begin
      est_s1     <= motion_attr[motion_in_state.ion].motion;
      present_s1 <= (motion_in_state.kind != KindCoast);
      on_s1      <= motion_live.on[motion_in_state.species];
      rate_s1    <= motion_live.rate[motion_in_state.species];
      limit_s1   <= motion_live.limit[motion_in_state.species];
      old_s1     <= motion_in_state.motion;
    end
  end

  // Judge the estimate, take its distance from the mean and pick the shift
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      logic signed [       MeanW-1:0] target_x;
      logic signed [       MeanW-1:0] target_y;
      logic        [CountLengthW-1:0] length;
      target_x = {est_s1.vx, MeanShift'(0)};
      target_y = {est_s1.vy, MeanShift'(0)};
      length   = bit_length(old_s1.count);
      diff_x_s2 <= GapW'(target_x) - GapW'(old_s1.mean_x);
      diff_y_s2 <= GapW'(target_y) - GapW'(old_s1.mean_y);
      take_s2     <= present_s1 && est_s1.flags.estimated && !est_s1.flags.clipped &&
          !est_s1.flags.singular && !est_s1.flags.saturated;
      if (length < CountLengthW'(rate_s1)) begin
        shift_s2 <= MotionRateW'(length);
      end else begin
        shift_s2 <= rate_s1;
      end
      on_s2 <= on_s1;
      rate_s2 <= rate_s1;
      limit_s2 <= limit_s1;
      triple_s2 <= LimitTripleW'(limit_s1) + LimitTripleW'({limit_s1, 1'b0});
      old_s2 <= old_s1;
    end
  end

  // Move the means and count the estimate
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      avg_s3.mean_x <= mean_step(old_s2.mean_x, diff_x_s2, take_s2, shift_s2);
      avg_s3.mean_y <= mean_step(old_s2.mean_y, diff_y_s2, take_s2, shift_s2);
      avg_s3.alarm  <= old_s2.alarm;
      if (take_s2 && old_s2.count != CountMax) begin
        avg_s3.count <= old_s2.count + 1'b1;
      end else begin
        avg_s3.count <= old_s2.count;
      end
      on_s3     <= on_s2;
      rate_s3   <= rate_s2;
      limit_s3  <= limit_s2;
      triple_s3 <= triple_s2;
    end
  end

  // Add the reported averages
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sum_s4 <= MotionSumW'(avg_s3.mean_x >>> MeanShift) + MotionSumW'(avg_s3.mean_y >>> MeanShift);
      enough_s4 <= (avg_s3.count >> rate_s3) != '0;
      avg_s4 <= avg_s3;
      on_s4 <= on_s3;
      limit_s4 <= limit_s3;
      triple_s4 <= triple_s3;
    end
  end

  // Judge the alarm
  assign rise_s4 = !avg_s4.alarm && enough_s4 &&
      (CompareW'(sum_s4) >= CompareW'(signed'({1'b0, limit_s4})));
  assign fall_s4 = avg_s4.alarm &&
      ((CompareW'(sum_s4) <<< 2) < CompareW'(signed'({1'b0, triple_s4})));

  // Send a change, and clear a track whose estimator is off without one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s5 <= 1'b0;
    end else begin
      event_valid_s5 <= valid_q[3] && on_s4 && (rise_s4 || fall_s4);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (on_s4) begin
        avg_s5       <= avg_s4;
        avg_s5.alarm <= (avg_s4.alarm && !fall_s4) || rise_s4;
      end else begin
        avg_s5 <= '0;
      end
      event_s5                      <= '0;
      event_s5.kind                 <= EvMotion;
      event_s5.payload[IonIdxW-1:0] <= idx_q[3];
      event_s5.payload[RisingBit]   <= rise_s4;
      event_s5.frame_num            <= motion_frame_num;
    end
  end

  assign motion_write             = valid_q[Stages-1];
  assign motion_write_idx         = idx_q[Stages-1];
  assign motion_write_avg         = avg_s5;
  assign motion_done              = done_q[Stages-1];
  assign track_result_event_valid = event_valid_s5;
  assign track_result_event       = event_s5;

endmodule
