// Rotating-mode arithmetic units with flat ports for the testbench

module pxt_track_rot_arith_tb
  import pxt_pkg::*;
  import pxt_track_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // CORDIC
    input  logic                           cordic_start,
    input  logic                           cordic_vector,
    input  logic        [      AngleW-1:0] cordic_angle,
    input  logic signed [     RotSumW-1:0] cordic_x,
    input  logic signed [     RotSumW-1:0] cordic_y,
    output logic                           cordic_busy,
    output logic                           cordic_done,
    output logic signed [       TrigW-1:0] cordic_sin,
    output logic signed [       TrigW-1:0] cordic_cos,
    output logic signed [      AngleW-1:0] cordic_delta,
    output logic        [     RotMagW-1:0] cordic_mag,
    // Turn pipeline
    input  logic                           turn_in_valid,
    input  logic                           turn_in_back,
    input  logic signed [       TrigW-1:0] turn_in_sin,
    input  logic signed [       TrigW-1:0] turn_in_cos,
    input  logic signed [   TrackPosW-1:0] turn_in_x,
    input  logic signed [   TrackPosW-1:0] turn_in_y,
    input  logic signed [  RotOffsetW-1:0] turn_in_off_x,
    input  logic signed [  RotOffsetW-1:0] turn_in_off_y,
    input  logic        [        TagW-1:0] turn_in_tag,
    output logic                           turn_out_valid,
    output logic signed [ TurnCoarseW-1:0] turn_out_coarse_x,
    output logic signed [ TurnCoarseW-1:0] turn_out_coarse_y,
    output logic signed [      QFineW-1:0] turn_out_fine_x,
    output logic signed [      QFineW-1:0] turn_out_fine_y,
    output logic        [        TagW-1:0] turn_out_tag,
    // Sums and residual
    input  logic                           sums_clear,
    input  logic                           sums_valid,
    input  logic signed [      QFineW-1:0] sums_qx,
    input  logic signed [      QFineW-1:0] sums_qy,
    input  logic signed [   TrackPosW-1:0] sums_mx,
    input  logic signed [   TrackPosW-1:0] sums_my,
    output logic        [     IonCntW-1:0] sums_n,
    output logic signed [     RotSumW-1:0] sums_sx,
    output logic signed [     RotSumW-1:0] sums_sd,
    output logic        [      RotQ2W-1:0] sums_q2,
    output logic        [      RotM2W-1:0] sums_m2,
    output logic                           sums_busy,
    input  logic                           resid_start,
    input  logic        [     RotMagW-1:0] resid_mag,
    input  logic        [RotResidualW-1:0] resid_limit,
    output logic                           resid_done,
    output logic        [     RotResW-1:0] resid_value,
    output logic                           resid_ok
);

  pxt_track_turn_in_t  turn_in;
  pxt_track_turn_out_t turn_out;
  pxt_track_rot_sums_t sums;

  pxt_track_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .cordic_start (cordic_start),
      .cordic_vector(cordic_vector),
      .cordic_angle (cordic_angle),
      .cordic_x     (cordic_x),
      .cordic_y     (cordic_y),
      .cordic_busy  (cordic_busy),
      .cordic_done  (cordic_done),
      .cordic_sin   (cordic_sin),
      .cordic_cos   (cordic_cos),
      .cordic_delta (cordic_delta),
      .cordic_mag   (cordic_mag)
  );

  // Pack the turn operands
  assign turn_in.back  = turn_in_back;
  assign turn_in.sin   = turn_in_sin;
  assign turn_in.cos   = turn_in_cos;
  assign turn_in.x     = turn_in_x;
  assign turn_in.y     = turn_in_y;
  assign turn_in.off_x = turn_in_off_x;
  assign turn_in.off_y = turn_in_off_y;

  pxt_track_turn #(
      .TagW(TagW)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .turn_in_valid (turn_in_valid),
      .turn_in       (turn_in),
      .turn_in_tag   (turn_in_tag),
      .turn_out_valid(turn_out_valid),
      .turn_out      (turn_out),
      .turn_out_tag  (turn_out_tag)
  );

  assign turn_out_coarse_x = turn_out.coarse_x;
  assign turn_out_coarse_y = turn_out.coarse_y;
  assign turn_out_fine_x   = turn_out.fine_x;
  assign turn_out_fine_y   = turn_out.fine_y;

  pxt_track_rot_sums u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .sums_clear (sums_clear),
      .sums_valid (sums_valid),
      .sums_qx    (sums_qx),
      .sums_qy    (sums_qy),
      .sums_mx    (sums_mx),
      .sums_my    (sums_my),
      .sums       (sums),
      .sums_busy  (sums_busy),
      .resid_start(resid_start),
      .resid_mag  (resid_mag),
      .resid_limit(resid_limit),
      .resid_done (resid_done),
      .resid_value(resid_value),
      .resid_ok   (resid_ok)
  );

  // Unpack the sums
  assign sums_n  = sums.n;
  assign sums_sx = sums.sx;
  assign sums_sd = sums.sd;
  assign sums_q2 = sums.q2;
  assign sums_m2 = sums.m2;

endmodule
