// Track update pipeline

module pxt_track_update
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          update_start,
    input  logic             [   IonCntW-1:0]             update_sites,
    input  logic             [    GainQW-1:0]             update_alpha,
    input  logic             [    GainQW-1:0]             update_beta,
    input  logic             [MaxSpecies-1:0][CoastW-1:0] update_coast_limit,
    input  logic             [     CostW-1:0]             update_skip_site,
    input  logic             [ FrameNumW-1:0]             update_frame_num,
    input  pxt_track_pos_t   [   MaxIons-1:0]             update_track_pos,
    input  pxt_track_state_t [   MaxIons-1:0]             update_track_state,
    input  pxt_track_ion_t   [   MaxIons-1:0]             update_ion,
    input  pxt_track_attr_t  [   MaxIons-1:0]             update_attr,
    input  logic                                          update_rotating,
    input  pxt_track_pos_t   [   MaxIons-1:0]             update_turned,
    input  pxt_track_pos_t   [   MaxIons-1:0]             update_lab_pred,
    input  logic                                          assign_track_match_valid,
    output logic                                          assign_track_match_ready,
    input  pxt_match_t                                    assign_track_match,
    output logic                                          update_write,
    output logic             [   IonIdxW-1:0]             update_write_idx,
    output pxt_track_pos_t                                update_write_pos,
    output pxt_track_state_t                              update_write_state,
    output logic                                          update_done,
    output logic             [   IonCntW-1:0]             update_survivors,
    output logic             [   IonCntW-1:0]             update_matched,
    output logic             [   MaxIons-1:0]             update_ion_used,
    output logic             [   DpCostW-1:0]             update_cost,
    output logic                                          track_result_event_valid,
    output pxt_event_t                                    track_result_event,
    output logic                                          track_count_ion_lost
);

  localparam int unsigned Stages = 6;
  localparam int unsigned StepW = GainProdW - GainQW;
  localparam int unsigned SumW = TrackPosW + 2;
  localparam logic signed [GainProdW-1:0] Half = GainProdW'(1 << (GainQW - 1));
  localparam int unsigned GainHalfW = GainQW / 2;
  localparam int unsigned PartW = DiffW + GainHalfW + 1;
  localparam logic [CoastW-1:0] CoastMax = '1;

  typedef struct packed {
    logic               valid;
    logic               last;
    logic               matched;
    logic [IonIdxW-1:0] site;
    logic [IonIdxW-1:0] ion;
  } pxt_track_update_tag_t;

  // Products of a residual with the high and low halves of a gain
  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } pxt_track_gain_t;

  pxt_track_update_tag_t [   Stages-1:0] tag_q;
  pxt_track_update_tag_t                 tag_in;
  logic                                  match_fire;
  logic                                  open_q;

  // Stage 0: the track and its ion
  pxt_track_pos_t                        pos_s0;
  pxt_track_state_t                      state_s0;

  // Stage 1: prediction and measurement, and the lab pair for the cost
  logic signed           [TrackPosW-1:0] pred_x_s1;
  logic signed           [TrackPosW-1:0] pred_y_s1;
  logic signed           [TrackPosW-1:0] meas_x_s1;
  logic signed           [TrackPosW-1:0] meas_y_s1;
  logic signed           [TrackPosW-1:0] lab_pred_x_s1;
  logic signed           [TrackPosW-1:0] lab_pred_y_s1;
  logic                  [     PosW-1:0] lab_x_s1;
  logic                  [     PosW-1:0] lab_y_s1;
  pxt_track_state_t                      state_s1;
  logic                                  lost_s1;

  // Stages 2 to 5
  logic signed           [TrackPosW-1:0] pred_x_s2;
  logic signed           [TrackPosW-1:0] pred_y_s2;
  logic signed           [TrackPosW-1:0] pred_x_s3;
  logic signed           [TrackPosW-1:0] pred_y_s3;
  logic signed           [TrackPosW-1:0] pred_x_s4;
  logic signed           [TrackPosW-1:0] pred_y_s4;
  pxt_track_state_t                      state_s2;
  pxt_track_state_t                      state_s3;
  pxt_track_state_t                      state_s4;
  logic                                  lost_s2;
  logic                                  lost_s3;
  logic                                  lost_s4;
  logic                                  lost_s5;
  logic signed           [    DiffW-1:0] resid_x_s2;
  logic signed           [    DiffW-1:0] resid_y_s2;
  pxt_track_gain_t                       gain_px_s3;
  pxt_track_gain_t                       gain_py_s3;
  pxt_track_gain_t                       gain_vx_s3;
  pxt_track_gain_t                       gain_vy_s3;
  logic signed           [    StepW-1:0] step_px_s4;
  logic signed           [    StepW-1:0] step_py_s4;
  logic signed           [    StepW-1:0] step_vx_s4;
  logic signed           [    StepW-1:0] step_vy_s4;
  pxt_track_pos_t                        pos_s5;
  pxt_track_state_t                      state_s5;

  // The stage tags carry the lane timing, so the lane's own valid is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  dist_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [    CostW-1:0] dist_cost;
  logic signed           [TrackPosW-1:0] dist_pred_x;
  logic signed           [TrackPosW-1:0] dist_pred_y;

  logic                  [  IonCntW-1:0] survivors_q;
  logic                  [  IonCntW-1:0] matched_q;
  logic                  [  MaxIons-1:0] ion_used_q;
  logic                  [  DpCostW-1:0] cost_q;
  logic                                  done_q;
  logic                                  event_valid_q;
  pxt_event_t                            event_q;

  // Multiply by each half of a gain
  function automatic pxt_track_gain_t gain_parts(logic signed [DiffW-1:0] resid,
                                                 logic [GainQW-1:0] gain);
    pxt_track_gain_t parts;
    parts.high = resid * signed'({1'b0, gain[GainQW-1:GainHalfW]});
    parts.low  = resid * signed'({1'b0, gain[GainHalfW-1:0]});
    return parts;
  endfunction

  // Join the halves, round and scale: (gain * resid + 128) >>> 8
  function automatic logic signed [StepW-1:0] gain_step(pxt_track_gain_t parts);
    logic signed [GainProdW-1:0] product;
    product = (GainProdW'(parts.high) <<< GainHalfW) + GainProdW'(parts.low) + Half;
    return StepW'(product >>> GainQW);
  endfunction

  assign assign_track_match_ready = 1'b1;
  assign match_fire = assign_track_match_valid && open_q;

  // A job with no sites answers with one empty beat, which updates nothing
  always_comb begin
    tag_in         = '0;
    tag_in.valid   = match_fire && (update_sites != '0);
    tag_in.last    = assign_track_match.last;
    tag_in.matched = assign_track_match.matched;
    tag_in.site    = assign_track_match.site;
    tag_in.ion     = assign_track_match.ion;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      tag_q  <= '0;
    end else begin
      if (update_start) begin
        open_q <= 1'b1;
      end else if (match_fire && assign_track_match.last) begin
        open_q <= 1'b0;
      end
      tag_q <= {tag_q[Stages-2:0], tag_in};
    end
  end

  // Fetch the track
  always_ff @(posedge clk) begin
    if (tag_in.valid) begin
      pos_s0   <= update_track_pos[tag_in.site];
      state_s0 <= update_track_state[tag_in.site];
    end
  end

  // Predict, fetch the ion, count the coast
  always_ff @(posedge clk) begin
    if (tag_q[0].valid) begin
      logic [CoastW-1:0] coast_next;
      pred_x_s1 <= predict(pos_s0.x, state_s0.vel_x);
      pred_y_s1 <= predict(pos_s0.y, state_s0.vel_y);
      if (update_rotating) begin
        meas_x_s1 <= update_turned[tag_q[0].ion].x;
        meas_y_s1 <= update_turned[tag_q[0].ion].y;
      end else begin
        meas_x_s1 <= TrackPosW'(update_ion[tag_q[0].ion].x);
        meas_y_s1 <= TrackPosW'(update_ion[tag_q[0].ion].y);
      end
      lab_pred_x_s1   <= update_lab_pred[tag_q[0].site].x;
      lab_pred_y_s1   <= update_lab_pred[tag_q[0].site].y;
      lab_x_s1        <= update_ion[tag_q[0].ion].x;
      lab_y_s1        <= update_ion[tag_q[0].ion].y;
      state_s1        <= state_s0;
      state_s1.origin <= tag_q[0].site;
      // Judge the loss on the saturated count, so a limit of 255 never loses a track
      coast_next = (state_s0.coast == CoastMax) ? CoastMax : state_s0.coast + 1'b1;
      if (tag_q[0].matched) begin
        state_s1.coast   <= '0;
        state_s1.kind    <= KindMatch;
        state_s1.ion     <= update_ion[tag_q[0].ion].arrival;
        state_s1.species <= update_attr[update_ion[tag_q[0].ion].arrival].species;
        lost_s1          <= 1'b0;
      end else begin
        state_s1.coast <= coast_next;
        state_s1.kind  <= KindCoast;
        lost_s1        <= coast_next > update_coast_limit[state_s0.species];
      end
    end
  end

  // Residuals
  always_ff @(posedge clk) begin
    if (tag_q[1].valid) begin
      resid_x_s2 <= DiffW'(meas_x_s1) - DiffW'(pred_x_s1);
      resid_y_s2 <= DiffW'(meas_y_s1) - DiffW'(pred_y_s1);
      pred_x_s2  <= pred_x_s1;
      pred_y_s2  <= pred_y_s1;
      state_s2   <= state_s1;
      lost_s2    <= lost_s1;
    end
  end

  // Gain products in two halves, so that no stage holds a whole multiply
  always_ff @(posedge clk) begin
    if (tag_q[2].valid) begin
      gain_px_s3 <= gain_parts(resid_x_s2, update_alpha);
      gain_py_s3 <= gain_parts(resid_y_s2, update_alpha);
      gain_vx_s3 <= gain_parts(resid_x_s2, update_beta);
      gain_vy_s3 <= gain_parts(resid_y_s2, update_beta);
      pred_x_s3  <= pred_x_s2;
      pred_y_s3  <= pred_y_s2;
      state_s3   <= state_s2;
      lost_s3    <= lost_s2;
    end
  end

  // Round and scale
  always_ff @(posedge clk) begin
    if (tag_q[3].valid) begin
      step_px_s4 <= gain_step(gain_px_s3);
      step_py_s4 <= gain_step(gain_py_s3);
      step_vx_s4 <= gain_step(gain_vx_s3);
      step_vy_s4 <= gain_step(gain_vy_s3);
      pred_x_s4  <= pred_x_s3;
      pred_y_s4  <= pred_y_s3;
      state_s4   <= state_s3;
      lost_s4    <= lost_s3;
    end
  end

  // Correct a matched track, carry a coasting one
  always_ff @(posedge clk) begin
    if (tag_q[4].valid) begin
      state_s5 <= state_s4;
      lost_s5  <= lost_s4;
      if (tag_q[4].matched) begin
        pos_s5.x       <= sat_pos(SumW'(pred_x_s4) + SumW'(step_px_s4));
        pos_s5.y       <= sat_pos(SumW'(pred_y_s4) + SumW'(step_py_s4));
        state_s5.vel_x <= sat_vel(SumW'(state_s4.vel_x) + SumW'(step_vx_s4));
        state_s5.vel_y <= sat_vel(SumW'(state_s4.vel_y) + SumW'(step_vy_s4));
      end else begin
        pos_s5.x       <= pred_x_s4;
        pos_s5.y       <= pred_y_s4;
        state_s5.vel_x <= '0;
        state_s5.vel_y <= '0;
      end
    end
  end

  // Cost of the matched pair, for the total. In rotating mode the assignment
  // costed the lab prediction against the ion in the window, so take that pair
  // and not the turned one, which rounds differently.
  assign dist_pred_x = update_rotating ? lab_pred_x_s1 : pred_x_s1;
  assign dist_pred_y = update_rotating ? lab_pred_y_s1 : pred_y_s1;

  pxt_track_dist u_dist (
      .clk            (clk),
      .rst_n          (rst_n),
      .dist_valid     (tag_q[1].valid),
      .dist_pred_x    (dist_pred_x),
      .dist_pred_y    (dist_pred_y),
      .dist_meas_x    (lab_x_s1),
      .dist_meas_y    (lab_y_s1),
      .dist_gate      (CostForbidden),
      .dist_cost_valid(dist_valid),
      .dist_cost      (dist_cost)
  );

  // Count, sum and report losses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      survivors_q   <= '0;
      matched_q     <= '0;
      ion_used_q    <= '0;
      cost_q        <= '0;
      done_q        <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else if (update_start) begin
      survivors_q   <= '0;
      matched_q     <= '0;
      ion_used_q    <= '0;
      cost_q        <= '0;
      done_q        <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      done_q        <= (match_fire && update_sites == '0) ||
          (tag_q[Stages-1].valid && tag_q[Stages-1].last);
      event_valid_q <= 1'b0;
      if (tag_in.valid && tag_in.matched) begin
        ion_used_q[tag_in.ion] <= 1'b1;
      end
      if (tag_q[Stages-1].valid) begin
        if (tag_q[Stages-1].matched) begin
          matched_q <= matched_q + 1'b1;
          cost_q    <= cost_q + DpCostW'(dist_cost);
        end else begin
          cost_q <= cost_q + DpCostW'(update_skip_site);
        end
        if (!lost_s5) begin
          survivors_q <= survivors_q + 1'b1;
        end else begin
          event_valid_q     <= 1'b1;
          event_q.kind      <= EvIonLost;
          event_q.merged    <= '0;
          event_q.payload   <= EvPayloadW'(tag_q[Stages-1].site);
          event_q.frame_num <= update_frame_num;
        end
      end
    end
  end

  // Write survivors back in site order, closed up over the lost ones
  assign update_write             = tag_q[Stages-1].valid && !lost_s5;
  assign update_write_idx         = IonIdxW'(survivors_q);
  assign update_write_pos         = pos_s5;
  assign update_write_state       = state_s5;

  assign update_done              = done_q;
  assign update_survivors         = survivors_q;
  assign update_matched           = matched_q;
  assign update_ion_used          = ion_used_q;
  assign update_cost              = cost_q;
  assign track_result_event_valid = event_valid_q;
  assign track_result_event       = event_q;
  assign track_count_ion_lost     = event_valid_q;

endmodule
