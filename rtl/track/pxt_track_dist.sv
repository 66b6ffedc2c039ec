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
  localparam int unsigned LowW = (DiffW + 1) / 2;
  localparam int unsigned HighW = DiffW - LowW;

  logic                          valid_s1;
  logic                          valid_s2;
  logic                          valid_s3;
  logic                          valid_s4;
  logic signed [      DiffW-1:0] diff_x_s1;
  logic signed [      DiffW-1:0] diff_y_s1;
  logic        [      CostW-1:0] gate_s1;
  logic        [      CostW-1:0] gate_s2;
  logic        [      CostW-1:0] gate_s3;
  logic        [    2*HighW-1:0] high_x_s2;
  logic        [    2*HighW-1:0] high_y_s2;
  logic signed [      DiffW+1:0] middle_x_s2;
  logic signed [      DiffW+1:0] middle_y_s2;
  logic        [     2*LowW-1:0] low_x_s2;
  logic        [     2*LowW-1:0] low_y_s2;
  logic        [    SquareW-1:0] square_x_s2;
  logic        [    SquareW-1:0] square_y_s2;
  // The low bits of the sum only carry into the scaled cost
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       SumW-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SumW-ShiftW-1:0] scaled_s3;
  logic        [      CostW-1:0] cost_s4;
  logic        [      CostW-1:0] clipped;

  // Products of the signed high half and the unsigned low half of a difference
  function automatic logic [2*HighW-1:0] square_high(logic signed [HighW-1:0] high);
    logic signed [2*HighW-1:0] product;
    product = high * high;
    return product;
  endfunction

  function automatic logic signed [DiffW+1:0] square_middle(logic signed [HighW-1:0] high,
                                                            logic [LowW-1:0] low);
    return high * signed'({1'b0, low});
  endfunction

  function automatic logic [2*LowW-1:0] square_low(logic [LowW-1:0] low);
    return low * low;
  endfunction

  // Rebuild the square from its three parts
  function automatic logic [SquareW-1:0] square_join(
      logic [2*HighW-1:0] high, logic signed [DiffW+1:0] middle, logic [2*LowW-1:0] low);
    return (SquareW'(high) << (2 * LowW)) + (SquareW'(middle) << (LowW + 1)) + SquareW'(low);
  endfunction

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

  // Square each axis as three partial products of its high and low halves; a whole
  // 21-bit square does not fit one cycle with margin
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      high_x_s2   <= square_high(diff_x_s1[DiffW-1:LowW]);
      high_y_s2   <= square_high(diff_y_s1[DiffW-1:LowW]);
      middle_x_s2 <= square_middle(diff_x_s1[DiffW-1:LowW], diff_x_s1[LowW-1:0]);
      middle_y_s2 <= square_middle(diff_y_s1[DiffW-1:LowW], diff_y_s1[LowW-1:0]);
      low_x_s2    <= square_low(diff_x_s1[LowW-1:0]);
      low_y_s2    <= square_low(diff_y_s1[LowW-1:0]);
      gate_s2     <= gate_s1;
    end
  end

  // Add the partial products, the squares and scale
  assign square_x_s2 = square_join(high_x_s2, middle_x_s2, low_x_s2);
  assign square_y_s2 = square_join(high_y_s2, middle_y_s2, low_y_s2);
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
