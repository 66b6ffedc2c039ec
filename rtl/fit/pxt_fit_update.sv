// Steps back to the parameter scales, clip and update

module pxt_fit_update
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
#(
    parameter int unsigned AtW = 90
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [        AtW-1:0] at,
    input  logic signed    [  SolveVecW-1:0] solve_b,
    input  logic signed    [  SolveVecW-1:0] solve_a,
    input  logic signed    [    MacOutW-1:0] solve_y,
    input  logic signed    [    MacOutW-1:0] solve_x,
    input  pxt_fit_shift_t                   shift_b,
    input  pxt_fit_shift_t                   shift_a,
    input  pxt_fit_shift_t                   shift_y,
    input  pxt_fit_shift_t                   shift_x,
    input  logic                             singular,
    input  logic           [    IonIdxW-1:0] ion,
    input  pxt_fit_param_t                   now,
    input  logic           [           15:0] converge_threshold,
    input  logic           [     WidthW-1:0] win_width,
    input  logic           [    HeightW-1:0] win_height,
    // Width rounds: threshold, and the band of the ion's species
    input  logic                             width,
    input  logic           [MotionConvW-1:0] motion_converge,
    input  logic           [       VarW-1:0] band_low,
    input  logic           [       VarW-1:0] band_high,
    output logic                             upd_valid,
    output logic           [    IonIdxW-1:0] upd_ion,
    output pxt_fit_param_t                   upd_param,
    output logic                             upd_converged,
    output logic                             upd_clipped,
    output logic                             upd_singular
);

  // Offsets of the solver's schedule: the background step at 75, the
  // amplitude step at 78, y at 84, x at 87 and the update at Last
  localparam int unsigned Period = 5;
  localparam int unsigned Last = 89;
  localparam int unsigned StepW = 20;
  localparam int unsigned ParStepW = 26;
  localparam int unsigned WideW = 80;

  typedef pxt_fit_shift_t shift_t;

  function automatic int unsigned slot(input int unsigned from, input int unsigned t);
    return (t - from) / Period;
  endfunction

  // Shift left by s (right when negative). A left shift beyond w saturates
  // every value but zero, so the shift stops there and the limit to w bits
  // follows in the next stage.
  function automatic logic signed [WideW-1:0] shift_part(input logic signed [MacOutW-1:0] v,
                                                         input shift_t s, input int unsigned w);
    if (s >= 0) begin
      return WideW'(v) <<< ((int'(s) > int'(w)) ? w : int'(s));
    end
    return WideW'(v) >>> (-int'(s));
  endfunction

  // Limit to the symmetric range of w bits
  function automatic logic signed [WideW-1:0] limit_to(input logic signed [WideW-1:0] v,
                                                       input int unsigned w);
    logic signed [WideW-1:0] hi;
    hi = (WideW'(1) <<< (w - 1)) - 1;
    if (v > hi) return hi;
    if (v < -hi) return -hi;
    return v;
  endfunction

  // Shift the steps back to their scales and limit them. A damped ion's
  // shifts are one place further right, so its steps are exactly halved.
  logic signed [WideW-1:0] ab_wide_q;
  logic signed [WideW-1:0] xy_wide_q;
  logic signed [ParStepW-1:0] da_q;
  logic signed [ParStepW-1:0] db_q;
  logic signed [StepW-1:0] dx_q;
  logic signed [StepW-1:0] dy_q;

  always_ff @(posedge clk) begin
    if (at[75]) ab_wide_q <= shift_part(MacOutW'(solve_b), shift_b, ParStepW);
    if (at[76]) db_q <= ParStepW'(limit_to(ab_wide_q, ParStepW));
    if (at[78]) ab_wide_q <= shift_part(MacOutW'(solve_a), shift_a, ParStepW);
    if (at[79]) da_q <= ParStepW'(limit_to(ab_wide_q, ParStepW));
    if (at[84]) xy_wide_q <= shift_part(solve_y, shift_y, StepW);
    if (at[85]) dy_q <= StepW'(limit_to(xy_wide_q, StepW));
    if (at[87]) xy_wide_q <= shift_part(solve_x, shift_x, StepW);
    if (at[88]) dx_q <= StepW'(limit_to(xy_wide_q, StepW));
  end

  logic [ParStepW-1:0] da_h[slot(80, Last)+1];
  logic [ParStepW-1:0] db_h[slot(77, Last)+1];

  pxt_fit_hold #(
      .Width (ParStepW),
      .Stages(slot(80, Last)),
      .From  (80),
      .AtW   (AtW)
  ) u_da (
      .clk  (clk),
      .at   (at),
      .value(da_q),
      .held (da_h)
  );

  pxt_fit_hold #(
      .Width (ParStepW),
      .Stages(slot(77, Last)),
      .From  (77),
      .AtW   (AtW)
  ) u_db (
      .clk  (clk),
      .at   (at),
      .value(db_q),
      .held (db_h)
  );

  // Clip the position steps to one pixel, clamp to the window and limits.
  // A width round clips its two steps to C and clamps to the band instead.
  localparam logic signed [StepW-1:0] OnePixel = StepW'(1 << FitPosFrac);
  localparam logic signed [StepW-1:0] WidthClip = StepW'(WidthStepClip);

  // A step held at the limit of its format never counts as converged,
  // because the threshold can lie above that limit.
  localparam logic signed [StepW-1:0] StepHeld = StepW'((1 << (StepW - 1)) - 1);

  logic signed [StepW-1:0] step_x;
  logic signed [StepW-1:0] step_y;
  logic signed [ParStepW-1:0] step_a;
  logic signed [ParStepW-1:0] step_b;
  logic signed [StepW-1:0] clip_x;
  logic signed [StepW-1:0] clip_y;
  logic signed [FitPosW:0] new_x;
  logic signed [FitPosW:0] new_y;
  logic signed [FitPosW:0] max_x;
  logic signed [FitPosW:0] max_y;
  logic signed [ParStepW:0] new_a;
  logic signed [ParStepW:0] new_b;
  logic signed [StepW-1:0] abs_x;
  logic signed [StepW-1:0] abs_y;
  logic [23:0] limit;
  logic signed [StepW-1:0] clip;
  logic signed [FitPosW:0] min_x;
  logic signed [FitPosW:0] min_y;
  logic step_clip;
  logic step_held;
  logic pos_clip;

  assign step_x = dx_q;
  assign step_y = dy_q;
  assign step_a = da_h[slot(80, Last)];
  assign step_b = db_h[slot(77, Last)];

  always_comb begin
    abs_x = (step_x < 0) ? -step_x : step_x;
    abs_y = (step_y < 0) ? -step_y : step_y;
    if (width) begin
      limit = {6'b0, motion_converge, 2'b0};
      clip  = WidthClip;
      min_x = (FitPosW + 1)'(band_low);
      min_y = (FitPosW + 1)'(band_low);
      max_x = (FitPosW + 1)'(band_high);
      max_y = (FitPosW + 1)'(band_high);
    end else begin
      limit = {2'b0, converge_threshold, 6'b0};
      clip  = OnePixel;
      min_x = '0;
      min_y = '0;
      max_x = (FitPosW + 1)'(win_width - 1'b1) <<< FitPosFrac;
      max_y = (FitPosW + 1)'(win_height - 1'b1) <<< FitPosFrac;
    end
    clip_x = (step_x > clip) ? clip : (step_x < -clip) ? -clip : step_x;
    clip_y = (step_y > clip) ? clip : (step_y < -clip) ? -clip : step_y;
    step_clip = (abs_x > clip) || (abs_y > clip);
    step_held = (abs_x == StepHeld) || (abs_y == StepHeld);
    new_x = (FitPosW + 1)'(now.x) + (FitPosW + 1)'(clip_x);
    new_y = (FitPosW + 1)'(now.y) + (FitPosW + 1)'(clip_y);
    pos_clip = (new_x < min_x) || (new_x > max_x) || (new_y < min_y) || (new_y > max_y);
    if (new_x < min_x) new_x = min_x;
    if (new_x > max_x) new_x = max_x;
    if (new_y < min_y) new_y = min_y;
    if (new_y > max_y) new_y = max_y;
    new_a = $signed((ParStepW + 1)'({1'b0, now.amp})) + (ParStepW + 1)'(step_a);
    new_b = (ParStepW + 1)'(now.bg) + (ParStepW + 1)'(step_b);
    if (new_a < $signed((ParStepW + 1)'({1'b0, AmpMin}))) new_a = (ParStepW + 1)'({1'b0, AmpMin});
    if (new_a > $signed((ParStepW + 1)'({1'b0, AmpMax}))) new_a = (ParStepW + 1)'({1'b0, AmpMax});
    if (new_b < -(ParStepW + 1)'(1 << (BgW - 1))) new_b = -(ParStepW + 1)'(1 << (BgW - 1));
    if (new_b > (ParStepW + 1)'((1 << (BgW - 1)) - 1))
      new_b = (ParStepW + 1)'((1 << (BgW - 1)) - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= at[Last];
    end
  end

  always_ff @(posedge clk) begin
    if (at[Last]) begin
      upd_ion      <= ion;
      upd_singular <= singular;
      if (singular) begin
        upd_param     <= now;
        upd_converged <= 1'b0;
        upd_clipped   <= 1'b0;
      end else begin
        upd_param.x   <= FitPosW'(new_x);
        upd_param.y   <= FitPosW'(new_y);
        upd_param.amp <= AmpW'(new_a);
        upd_param.bg  <= BgW'(new_b);
        upd_converged <= (24'(abs_x) < limit) && (24'(abs_y) < limit) && !step_held;
        upd_clipped   <= step_clip || pos_clip;
      end
    end
  end

endmodule
