// Pipelined reciprocal square root

module pxt_rsqrt
  import pxt_rsqrt_pkg::*;
#(
    parameter int unsigned InW  = 44,
    parameter int unsigned TagW = 1,
    parameter int unsigned ExpW = $clog2(InW)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [     InW-1:0] in_x,
    input  logic [    TagW-1:0] in_tag,
    output logic                out_valid,
    output logic                out_zero,
    output logic [RsqrtFracW:0] out_y,
    output logic [    ExpW-1:0] out_exp,
    output logic [    TagW-1:0] out_tag
);

  localparam int unsigned Stages = 13;
  localparam int unsigned MantW = RsqrtFracW + 1;
  localparam int unsigned MantFracW = 16;
  localparam int unsigned ShiftW = InW + MantFracW;
  localparam int unsigned CorrLowW = 9;
  localparam int unsigned CorrHighW = MantW + 1 - CorrLowW;

  logic [Stages-1:0]           valid_q;
  logic [Stages-1:0][TagW-1:0] tag_q;
  logic [Stages-1:0]           zero_q;
  logic [Stages-1:0][ExpW-1:0] exp_q;

  // Stage 1: exponent from the leading one, x = m * 4^exp with m in [1, 4)
  logic [   InW-1:0]           x_s1;
  logic [  ExpW-1:0]           msb;
  always_comb begin
    msb = '0;
    for (int unsigned i = 0; i < InW; i++) begin
      if (in_x[i]) begin
        msb = ExpW'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_s1      <= in_x;
      exp_q[0]  <= msb >> 1;
      zero_q[0] <= (in_x == '0);
      tag_q[0]  <= in_tag;
    end
  end

  // Stage 2: mantissa m in Q2.16
  logic [ MantW-1:0] mant_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  // The leading one lands in the top two bits of the kept mantissa
  logic [ShiftW-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  assign shifted = {x_s1, MantFracW'(0)} >> {exp_q[0], 1'b0};

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      mant_s2 <= shifted[MantW-1:0];
    end
  end

  // Stage 3: seed from the top six bits of m
  logic [MantW-1:0] mant_s3;
  logic [MantW-1:0] y_s3;
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mant_s3 <= mant_s2;
      y_s3    <= rsqrt_seed(mant_s2[MantW-1-:RsqrtSeedIdxW]);
    end
  end

  // Stages 4 to 13: two Newton-Raphson steps, y = y * (3 - m * y^2) / 2.
  // The correction has a stage of its own, so that no stage holds a
  // subtract in front of a multiply, and the last product is formed from
  // two halves of the correction.
  logic [      1:0][          MantW-1:0] y_sq;
  logic [      1:0][          MantW-1:0] y_sq2;
  logic [      1:0][            MantW:0] my2;
  logic [      1:0][          MantW-1:0] y_m;
  logic [      1:0][            MantW:0] corr;
  logic [      1:0][          MantW-1:0] y_k;
  logic [      1:0][ MantW+CorrLowW-1:0] update_low;
  logic [      1:0][MantW+CorrHighW-1:0] update_high;
  logic [      1:0][          MantW-1:0] y_next;
  logic [      1:0][          MantW-1:0] mant_sq;
  logic [MantW-1:0]                      mant_m;
  logic [MantW-1:0]                      mant_k;
  logic [MantW-1:0]                      mant_p;
  logic [MantW-1:0]                      mant_c;

  for (genvar step = 0; step < 2; step++) begin : g_step
    logic [  MantW-1:0] mant_in;
    logic [  MantW-1:0] y_in;
    logic [2*MantW-1:0] square;
    logic [2*MantW-1:0] product;
    logic [  2*MantW:0] update;

    if (step == 0) begin : g_first
      assign mant_in = mant_s3;
      assign y_in    = y_s3;
    end else begin : g_second
      assign mant_in = mant_c;
      assign y_in    = y_next[0];
    end

    assign square = y_in * y_in;

    always_ff @(posedge clk) begin
      if (valid_q[2+5*step]) begin
        y_sq[step]    <= y_in;
        mant_sq[step] <= mant_in;
        y_sq2[step] <= MantW'(square >> RsqrtFracW);
      end
    end

    assign product = mant_sq[step] * y_sq2[step];

    always_ff @(posedge clk) begin
      if (valid_q[3+5*step]) begin
        y_m[step] <= y_sq[step];
        my2[step] <= (MantW + 1)'(product >> MantFracW);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[4+5*step]) begin
        y_k[step]  <= y_m[step];
        corr[step] <= (MantW + 1)'(3 << RsqrtFracW) - my2[step];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[5+5*step]) begin
        update_low[step]  <= y_k[step] * corr[step][CorrLowW-1:0];
        update_high[step] <= y_k[step] * corr[step][MantW:CorrLowW];
      end
    end

    assign update = ((2 * MantW + 1)'(update_high[step]) << CorrLowW) +
        (2 * MantW + 1)'(update_low[step]);

    always_ff @(posedge clk) begin
      if (valid_q[6+5*step]) begin
        y_next[step] <= MantW'(update >> (RsqrtFracW + 1));
      end
    end
  end

  // Mantissa beside the first step, then into the second
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mant_m <= mant_sq[0];
    end
    if (valid_q[4]) begin
      mant_k <= mant_m;
    end
    if (valid_q[5]) begin
      mant_p <= mant_k;
    end
    if (valid_q[6]) begin
      mant_c <= mant_p;
    end
  end

  // Control and pass-through fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  for (genvar s = 1; s < Stages; s++) begin : g_pass
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        tag_q[s]  <= tag_q[s-1];
        zero_q[s] <= zero_q[s-1];
        exp_q[s]  <= exp_q[s-1];
      end
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_zero  = zero_q[Stages-1];
  assign out_y     = y_next[1];
  assign out_exp   = exp_q[Stages-1];
  assign out_tag   = tag_q[Stages-1];

endmodule
