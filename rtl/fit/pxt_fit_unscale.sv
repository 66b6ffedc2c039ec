// Shift a solver step back to its scale

module pxt_fit_unscale #(
    parameter int unsigned InW  = 56,
    parameter int unsigned OutW = 20
) (
    input  logic                   clk,
    input  logic                   shift_valid,
    input  logic signed [     7:0] shift,
    input  logic                   value_valid,
    input  logic signed [ InW-1:0] value,
    output logic signed [OutW-1:0] out
);

  // The value is shifted left by shift (right when negative) and limited to
  // +-(2^(OutW-1) - 1). A left shift of OutW or more saturates every value
  // but zero, so the left amount stops there, and a right shift of 63 already
  // leaves only sign bits.
  localparam int unsigned AmountW = 6;
  localparam int unsigned MaxLeft = OutW;
  localparam int unsigned MaxRight = 63;
  localparam int unsigned GroupW = 8;
  localparam int unsigned NumGroups = (InW + MaxLeft + GroupW - 1) / GroupW;
  localparam int unsigned WideW = NumGroups * GroupW;
  localparam logic signed [OutW-1:0] Hi = {1'b0, {(OutW - 1) {1'b1}}};

  if (MaxLeft > MaxRight) begin : g_bad_width
    $error("pxt_fit_unscale: OutW must be at most %0d", MaxRight);
  end

  logic [AmountW-1:0] amount;
  logic left;

  always_comb begin
    left = shift >= 0;
    if (left) begin
      amount = (shift > $signed(8'(MaxLeft))) ? AmountW'(MaxLeft) : AmountW'(shift);
    end else begin
      amount = (shift < -8'sd63) ? AmountW'(MaxRight) : AmountW'(-shift);
    end
  end

  // Each group of bits of the shifter has its own copy of the amount, kept
  // apart in synthesis, because one register driving the whole shifter is a
  // slow high fan-out net.
  (* dont_touch *)logic [  AmountW-1:0] amount_q[NumGroups];
  (* dont_touch *)logic [NumGroups-1:0] left_q;

  always_ff @(posedge clk) begin
    if (shift_valid) begin
      for (int g = 0; g < NumGroups; g++) begin
        amount_q[g] <= amount;
        left_q[g]   <= left;
      end
    end
  end

  // Shift by groups
  logic signed [WideW-1:0] wide;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    // Only this group's bits of each shift are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [WideW-1:0] moved;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      if (left_q[g]) begin
        moved = WideW'(value) <<< amount_q[g];
      end else begin
        moved = WideW'(value) >>> amount_q[g];
      end
    end

    assign wide[g*GroupW+:GroupW] = moved[g*GroupW+:GroupW];
  end

  // Limit to the symmetric range
  logic sign;
  logic above;
  logic below;

  assign sign  = wide[WideW-1];
  assign above = !sign && (|wide[WideW-2:OutW-1]);
  assign below = sign && !((&wide[WideW-2:OutW-1]) && (|wide[OutW-2:0]));

  always_ff @(posedge clk) begin
    if (value_valid) begin
      if (above) begin
        out <= Hi;
      end else if (below) begin
        out <= -Hi;
      end else begin
        out <= wide[OutW-1:0];
      end
    end
  end

endmodule
