// Inverse width from a squared width

module pxt_fit_rsqrt
  import pxt_fit_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [     VarW-1:0] in_square,
    input  logic        [     TagW-1:0] in_tag,
    output logic                        out_valid,
    output logic        [  InvSigW-1:0] out_inv,
    output logic        [   RatioW-1:0] out_ratio,
    output logic signed [VarShiftW-1:0] out_shift,
    output logic        [     TagW-1:0] out_tag
);

  localparam int unsigned Stages = RsqrtStages;
  localparam int unsigned MantW = 18;
  localparam int unsigned MantFrac = 16;
  localparam int unsigned ExpW = $clog2(VarW) - 1;
  localparam int unsigned IndexW = 8;
  localparam int unsigned FirstIndex = 64;
  localparam int unsigned Entries = 1 << IndexW;
  localparam int unsigned AW = 20;
  localparam int unsigned BW = 18;
  localparam int unsigned YW = 19;
  localparam int unsigned YFrac = 18;
  localparam int unsigned SeedW = AW + BW;
  // With s = m * 4^e in units of the input, the inverse width is
  // y * 2^(OutShift - e) in Q2.16 and the ratio 2^k / s is y^2 * 2^j for
  // k = 2e - 14 + j
  localparam int unsigned OutShift = VarFrac / 2 - (YFrac - InvFrac);
  localparam int unsigned LiftW = 2;

  // The lift j puts the ratio into [1.9, 3.8], the largest range in which
  // the width factors (g t r)^2 stay below 2: j = 1 up to m = 1/0.95, j = 2
  // up to m = 2/0.95, j = 3 above
  localparam logic [MantW-1:0] LiftOneMax = MantW'(68985);
  localparam logic [MantW-1:0] LiftTwoMax = MantW'(137970);

  typedef logic [Entries-1:0][SeedW-1:0] seed_table_t;

  // Seeds at the middle of each of the 192 steps of 1/64 in m = [1, 4):
  // a = 3 y / 2 and b = y^3 / 2 for y = 1/sqrt(m), so that one Newton step
  // is the single product y1 = a - m b. The first 64 entries, which only a
  // zero input reaches, repeat the seed of m = 1.
  function automatic seed_table_t make_seeds();
    seed_table_t seeds;
    for (int unsigned j = 0; j < Entries; j++) begin
      int unsigned odd;
      longint unsigned n;
      longint unsigned y;
      odd = 2 * ((j < FirstIndex) ? FirstIndex : j) + 1;
      n   = (64'd1 << (2 * YFrac + 7)) / 64'(odd);
      y   = 0;
      for (int k = YW + 1; k >= 0; k--) begin
        longint unsigned trial;
        trial = y | (64'd1 << k);
        if (trial * trial <= n) y = trial;
      end
      seeds[j] = {
        AW'((3 * y + 1) >> 1), BW'((y * y * y + (64'd1 << (2 * YFrac))) >> (2 * YFrac + 1))
      };
    end
    return seeds;
  endfunction

  localparam seed_table_t Seeds = make_seeds();

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][TagW-1:0] tag_q;
  logic [Stages-2:0][ExpW-1:0] exp_q;
  logic [Stages-3:0] low_q;
  logic [Stages-2:1][LiftW-1:0] lift_q;
  logic [ExpW:0] msb;
  logic [ExpW-1:0] exp_now;
  logic [MantW-1:0] mant_now;
  logic [MantW-1:0] mant_q;
  logic [MantW-1:0] mant_d;
  logic [AW-1:0] a_q;
  logic [BW-1:0] b_q;
  logic [YW-1:0] y_q;
  logic [YW+2:0] inv_wide;
  logic [2*YW-1:0] y_square_q;
  logic [InvSigW-1:0] inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  // Normalize to m in Q2.16
  always_comb begin
    msb = '0;
    for (int i = 0; i < int'(VarW); i++) begin
      if (in_square[i]) msb = (ExpW + 1)'(i);
    end
    exp_now  = ExpW'(msb >> 1);
    mant_now = MantW'({in_square, MantFrac'(0)} >> {exp_now, 1'b0});
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_q   <= mant_now;
      exp_q[0] <= exp_now;
      low_q[0] <= (in_square == '0) || (exp_now < ExpW'(OutShift));
      tag_q[0] <= in_tag;
    end
  end

  // Look up the seed, choose the lift
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      {a_q, b_q} <= Seeds[mant_q[MantW-1-:IndexW]];
      mant_d <= mant_q;
      lift_q[1] <= (mant_q < LiftOneMax) ? LiftW'(1) : (mant_q < LiftTwoMax) ? LiftW'(2) : LiftW'(3);
    end
  end

  // Take one Newton step
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      y_q <= YW'((AW + 1)'(a_q) - (AW + 1)'(((MantW + BW)'(mant_d) * (MantW + BW)'(b_q)) >>
          MantFrac));
    end
  end

  // Scale the inverse width back, rounded, and square y for the ratio
  always_comb begin
    inv_wide = (YW + 3)'(y_q);
    if (exp_q[2] > ExpW'(OutShift)) begin
      inv_wide = (inv_wide + ((YW + 3)'(1) << (exp_q[2] - ExpW'(OutShift) - 1))) >>
          (exp_q[2] - ExpW'(OutShift));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      if (low_q[2] || inv_wide >= (YW + 3)'(1 << InvSigW)) begin
        inv_q <= '1;
      end else begin
        inv_q <= InvSigW'(inv_wide);
      end
      y_square_q <= (2 * YW)'(y_q) * (2 * YW)'(y_q);
    end
  end

  // Lift the ratio, rounded
  localparam int unsigned ShiftW = ExpW + 2;
  logic [LiftW+2:0] ratio_shift;
  assign ratio_shift = (LiftW + 3)'(2 * YFrac - RatioFrac) - (LiftW + 3)'(lift_q[3]);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      out_inv   <= inv_q;
      out_ratio <= RatioW'((y_square_q + ((2 * YW)'(1) << (ratio_shift - 1'b1))) >> ratio_shift);
      out_shift <= VarShiftW'(ShiftW'({exp_q[3], 1'b0}) - ShiftW'(VarFrac) + ShiftW'(lift_q[3]));
    end
  end

  for (genvar s = 1; s < Stages; s++) begin : g_pass
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
    if (s < Stages - 1) begin : g_exp
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          exp_q[s] <= exp_q[s-1];
        end
      end
    end
    if (s < Stages - 2) begin : g_low
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          low_q[s] <= low_q[s-1];
        end
      end
    end
    if (s > 1 && s < Stages - 1) begin : g_lift
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          lift_q[s] <= lift_q[s-1];
        end
      end
    end
  end

  // The stages above are written out one by one, five of them
  if (Stages != 5) begin : g_bad_stages
    $error("pxt_fit_rsqrt: RsqrtStages is %0d, the pipeline has five stages", Stages);
  end

  assign out_valid = valid_q[Stages-1];
  assign out_tag   = tag_q[Stages-1];

endmodule
