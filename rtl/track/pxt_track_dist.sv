// Track to ion cost lane

module pxt_track_dist
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        dist_valid,
    input  logic signed [TrackPosW-1:0] dist_pred_x,
    input  logic signed [TrackPosW-1:0] dist_pred_y,
    input  logic        [     PosW-1:0] dist_meas_x,
    input  logic        [     PosW-1:0] dist_meas_y,
    input  logic        [    CostW-1:0] dist_gate,
    output logic                        dist_cost_valid,
    output logic        [    CostW-1:0] dist_cost
);

  localparam int unsigned SumW = SquareW;
  localparam int unsigned ShiftW = 12;

  logic                          valid_s1;
  logic                          valid_s2;
  logic                          valid_s3;
  logic                          valid_s4;
  logic signed [      DiffW-1:0] diff_x_s1;
  logic signed [      DiffW-1:0] diff_y_s1;
  logic        [      CostW-1:0] gate_s1;
  logic        [      CostW-1:0] gate_s2;
  logic        [      CostW-1:0] gate_s3;
  logic signed [    SquareW-1:0] square_x_s2;
  logic signed [    SquareW-1:0] square_y_s2;
  // The low bits of the sum only carry into the scaled cost
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       SumW-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SumW-ShiftW-1:0] scaled_s3;
  logic        [      CostW-1:0] cost_s4;
  logic        [      CostW-1:0] clipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= dist_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // Take the differences
  always_ff @(posedge clk) begin
    if (dist_valid) begin
      diff_x_s1 <= DiffW'(signed'({1'b0, dist_meas_x})) - DiffW'(dist_pred_x);
      diff_y_s1 <= DiffW'(signed'({1'b0, dist_meas_y})) - DiffW'(dist_pred_y);
      gate_s1   <= dist_gate;
    end
  end

  // Square each axis
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      square_x_s2 <= SquareW'(diff_x_s1) * SquareW'(diff_x_s1);
      square_y_s2 <= SquareW'(diff_y_s1) * SquareW'(diff_y_s1);
      gate_s2     <= gate_s1;
    end
  end

  // Add the squares and scale
  assign sum = SumW'(unsigned'(square_x_s2)) + SumW'(unsigned'(square_y_s2));

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      scaled_s3 <= sum[SumW-1:ShiftW];
      gate_s3   <= gate_s2;
    end
  end

  // Clip and gate
  assign clipped = (scaled_s3 > (SumW - ShiftW)'(CostClip)) ? CostClip : CostW'(scaled_s3);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      cost_s4 <= (clipped > gate_s3) ? CostForbidden : clipped;
    end
  end

  assign dist_cost_valid = valid_s4;
  assign dist_cost       = cost_s4;

endmodule
