// Pipelined signed multiplier

module pxt_match_mult #(
    parameter int unsigned AW     = 16,
    parameter int unsigned BW     = 16,
    parameter int unsigned SliceW = 8,
    parameter int unsigned PW     = AW + BW
) (
    input  logic                 clk,
    input  logic                 en_s0,
    input  logic                 en_s1,
    input  logic                 en_s2,
    input  logic                 en_s3,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    output logic signed [PW-1:0] p
);

  localparam int unsigned HighW = BW - 2 * SliceW;
  localparam int unsigned SumW = AW + BW;

  if (HighW < 2) begin : g_bad_slice
    $error("pxt_match_mult: b must be wider than two slices");
  end

  logic signed [      AW-1:0] a_q;
  logic signed [      BW-1:0] b_q;
  logic signed [AW+HighW-1:0] part_high_q;
  logic signed [ AW+SliceW:0] part_mid_q;
  logic signed [ AW+SliceW:0] part_low_q;
  logic signed [AW+HighW-1:0] part_high_s2;
  logic signed [    SumW-1:0] low_sum_q;

  // Take a private copy of the operands
  always_ff @(posedge clk) begin
    if (en_s0) begin
      a_q <= a;
      b_q <= b;
    end
  end

  // Partial products of three slices of b, the top one signed
  always_ff @(posedge clk) begin
    if (en_s1) begin
      part_high_q <= a_q * signed'(b_q[BW-1:2*SliceW]);
      part_mid_q  <= a_q * signed'({1'b0, b_q[2*SliceW-1:SliceW]});
      part_low_q  <= a_q * signed'({1'b0, b_q[SliceW-1:0]});
    end
  end

  // Add the two lower slices, then the top one
  always_ff @(posedge clk) begin
    if (en_s2) begin
      part_high_s2 <= part_high_q;
      low_sum_q    <= (SumW'(part_mid_q) <<< SliceW) + SumW'(part_low_q);
    end
  end

  always_ff @(posedge clk) begin
    if (en_s3) begin
      p <= PW'((SumW'(part_high_s2) <<< (2 * SliceW)) + low_sum_q);
    end
  end

endmodule
