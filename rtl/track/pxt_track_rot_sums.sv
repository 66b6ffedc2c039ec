// Exact sums and residual of the angle estimate

module pxt_track_rot_sums
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sums_clear,
    input  logic                                   sums_valid,
    input  logic signed         [      QFineW-1:0] sums_qx,
    input  logic signed         [      QFineW-1:0] sums_qy,
    input  logic signed         [   TrackPosW-1:0] sums_mx,
    input  logic signed         [   TrackPosW-1:0] sums_my,
    output pxt_track_rot_sums_t                    sums,
    output logic                                   sums_busy,
    input  logic                                   resid_start,
    input  logic                [     RotMagW-1:0] resid_mag,
    input  logic                [RotResidualW-1:0] resid_limit,
    output logic                                   resid_done,
    output logic                [     RotResW-1:0] resid_value,
    output logic                                   resid_ok
);

  // A fine value splits into a signed upper and an unsigned lower half
  localparam int unsigned LowW = 15;
  localparam int unsigned HighW = QFineW - LowW;
  localparam int unsigned CrossHighW = HighW + TrackPosW;
  localparam int unsigned CrossLowW = LowW + 1 + TrackPosW;
  localparam int unsigned CrossW = QFineW + TrackPosW;
  localparam int unsigned TermW = CrossW + 1;
  localparam int unsigned SquareHighW = QFineW + HighW;
  localparam int unsigned SquareLowW = QFineW + LowW + 1;
  localparam int unsigned QSquareW = 2 * QFineW;
  localparam int unsigned SquareSumW = QSquareW + 1;
  localparam int unsigned PosSquareW = 2 * TrackPosW;
  localparam int unsigned PosSquareSumW = PosSquareW + 1;
  localparam int unsigned Stages = 4;

  // Residual: Q2 + M2 * 2^16 - mag * 2^9, then >> 24
  localparam int unsigned M2Shift = 16;
  localparam int unsigned MagShift = 9;
  localparam int unsigned ResShift = 24;
  localparam int unsigned FitW = RotQ2W + 2;
  localparam int unsigned ResDiffW = FitW + 1;
  localparam int unsigned BoundW = RotResidualW + IonCntW;
  localparam int unsigned ResStages = 3;

  typedef struct packed {
    logic signed [CrossHighW-1:0] high;
    logic signed [CrossLowW-1:0]  low;
  } cross_t;

  typedef struct packed {
    logic signed [SquareHighW-1:0] high;
    logic signed [SquareLowW-1:0]  low;
  } square_t;

  logic                [       Stages-1:0] valid_q;

  // Input stage
  logic signed         [       QFineW-1:0] qx_s1;
  logic signed         [       QFineW-1:0] qy_s1;
  logic signed         [    TrackPosW-1:0] mx_s1;
  logic signed         [    TrackPosW-1:0] my_s1;

  // Partial products
  cross_t                                  qx_my_s2;
  cross_t                                  qy_mx_s2;
  cross_t                                  qx_mx_s2;
  cross_t                                  qy_my_s2;
  square_t                                 qx_qx_s2;
  square_t                                 qy_qy_s2;
  logic signed         [   PosSquareW-1:0] mx_mx_s2;
  logic signed         [   PosSquareW-1:0] my_my_s2;

  // Whole products
  logic signed         [       CrossW-1:0] qx_my_s3;
  logic signed         [       CrossW-1:0] qy_mx_s3;
  logic signed         [       CrossW-1:0] qx_mx_s3;
  logic signed         [       CrossW-1:0] qy_my_s3;
  logic signed         [     QSquareW-1:0] qx_qx_s3;
  logic signed         [     QSquareW-1:0] qy_qy_s3;
  logic signed         [   PosSquareW-1:0] mx_mx_s3;
  logic signed         [   PosSquareW-1:0] my_my_s3;

  // Terms of one site
  logic signed         [        TermW-1:0] sx_s4;
  logic signed         [        TermW-1:0] sd_s4;
  logic                [   SquareSumW-1:0] q2_s4;
  logic                [PosSquareSumW-1:0] m2_s4;

  pxt_track_rot_sums_t                     sums_q;

  logic                [    ResStages-1:0] resid_stage_q;
  logic                                    resid_done_q;
  logic                [      RotMagW-1:0] mag_q;
  logic                [ RotResidualW-1:0] limit_q;
  logic                [       RotQ2W-1:0] q2_q;
  logic                [       RotM2W-1:0] m2_q;
  logic                [      IonCntW-1:0] count_q;
  logic                [         FitW-1:0] fit_q;
  logic                [       BoundW-1:0] bound_q;
  logic signed         [     ResDiffW-1:0] diff_q;
  logic                [      RotResW-1:0] value_q;
  logic                                    ok_q;
  logic                [      RotResW-1:0] value;

  function automatic cross_t cross_parts(logic signed [QFineW-1:0] q,
                                         logic signed [TrackPosW-1:0] m);
    cross_parts.high = signed'(q[QFineW-1:LowW]) * m;
    cross_parts.low  = signed'({1'b0, q[LowW-1:0]}) * m;
  endfunction

  function automatic logic signed [CrossW-1:0] cross_whole(cross_t parts);
    return (CrossW'(parts.high) <<< LowW) + CrossW'(parts.low);
  endfunction

  function automatic square_t square_parts(logic signed [QFineW-1:0] q);
    square_parts.high = signed'(q[QFineW-1:LowW]) * q;
    square_parts.low  = signed'({1'b0, q[LowW-1:0]}) * q;
  endfunction

  function automatic logic signed [QSquareW-1:0] square_whole(square_t parts);
    return (QSquareW'(parts.high) <<< LowW) + QSquareW'(parts.low);
  endfunction

  // Track the terms in flight; a clear drops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (sums_clear) begin
      valid_q <= {{(Stages - 1) {1'b0}}, sums_valid};
    end else begin
      valid_q <= {valid_q[Stages-2:0], sums_valid};
    end
  end

  // Take a site
  always_ff @(posedge clk) begin
    if (sums_valid) begin
      qx_s1 <= sums_qx;
      qy_s1 <= sums_qy;
      mx_s1 <= sums_mx;
      my_s1 <= sums_my;
    end
  end

  // Form the partial products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      qx_my_s2 <= cross_parts(qx_s1, my_s1);
      qy_mx_s2 <= cross_parts(qy_s1, mx_s1);
      qx_mx_s2 <= cross_parts(qx_s1, mx_s1);
      qy_my_s2 <= cross_parts(qy_s1, my_s1);
      qx_qx_s2 <= square_parts(qx_s1);
      qy_qy_s2 <= square_parts(qy_s1);
      mx_mx_s2 <= mx_s1 * mx_s1;
      my_my_s2 <= my_s1 * my_s1;
    end
  end

  // Join the halves
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      qx_my_s3 <= cross_whole(qx_my_s2);
      qy_mx_s3 <= cross_whole(qy_mx_s2);
      qx_mx_s3 <= cross_whole(qx_mx_s2);
      qy_my_s3 <= cross_whole(qy_my_s2);
      qx_qx_s3 <= square_whole(qx_qx_s2);
      qy_qy_s3 <= square_whole(qy_qy_s2);
      mx_mx_s3 <= mx_mx_s2;
      my_my_s3 <= my_my_s2;
    end
  end

  // Form the terms of the site
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sx_s4 <= TermW'(qx_my_s3) - TermW'(qy_mx_s3);
      sd_s4 <= TermW'(qx_mx_s3) + TermW'(qy_my_s3);
      q2_s4 <= SquareSumW'(unsigned'(qx_qx_s3)) + SquareSumW'(unsigned'(qy_qy_s3));
      m2_s4 <= PosSquareSumW'(unsigned'(mx_mx_s3)) + PosSquareSumW'(unsigned'(my_my_s3));
    end
  end

  // Accumulate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_q <= '0;
    end else if (sums_clear) begin
      sums_q <= '0;
    end else if (valid_q[Stages-1]) begin
      sums_q.n  <= sums_q.n + 1'b1;
      sums_q.sx <= sums_q.sx + RotSumW'(sx_s4);
      sums_q.sd <= sums_q.sd + RotSumW'(sd_s4);
      sums_q.q2 <= sums_q.q2 + RotQ2W'(q2_s4);
      sums_q.m2 <= sums_q.m2 + RotM2W'(m2_s4);
    end
  end

  assign sums      = sums_q;
  assign sums_busy = |valid_q;

  // Residual, one step a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_stage_q <= '0;
      resid_done_q  <= 1'b0;
    end else begin
      resid_stage_q <= {resid_stage_q[ResStages-2:0], resid_start};
      resid_done_q  <= resid_stage_q[ResStages-1];
    end
  end

  // Take the magnitude, the limit and the final sums
  always_ff @(posedge clk) begin
    if (resid_start) begin
      mag_q   <= resid_mag;
      limit_q <= resid_limit;
      q2_q    <= sums_q.q2;
      m2_q    <= sums_q.m2;
      count_q <= sums_q.n;
    end
  end

  // Add the squares and scale the limit by the count
  always_ff @(posedge clk) begin
    if (resid_stage_q[0]) begin
      fit_q   <= FitW'(q2_q) + (FitW'(m2_q) << M2Shift);
      bound_q <= limit_q * count_q;
    end
  end

  // Take the magnitude off
  always_ff @(posedge clk) begin
    if (resid_stage_q[1]) begin
      diff_q <= signed'(ResDiffW'(fit_q)) - signed'(ResDiffW'(mag_q) << MagShift);
    end
  end

  // Clamp at zero, scale and compare
  assign value = diff_q[ResDiffW-1] ? '0 : RotResW'(diff_q >>> ResShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= '0;
      ok_q    <= 1'b0;
    end else if (resid_stage_q[ResStages-1]) begin
      value_q <= value;
      ok_q    <= (value <= RotResW'(bound_q));
    end
  end

  assign resid_done  = resid_done_q;
  assign resid_value = value_q;
  assign resid_ok    = ok_q;

endmodule
