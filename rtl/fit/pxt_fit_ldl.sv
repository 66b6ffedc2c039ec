// LDL-transpose solve of a scaled 4x4 system

module pxt_fit_ldl #(
    parameter int unsigned HW = 32,
    parameter int unsigned VW = 48,
    parameter int unsigned IW = 42
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic signed [HW-1:0] h           [10],
    input  logic signed [VW-1:0] b           [ 4],
    output logic                 out_valid,
    output logic signed [VW-1:0] d           [ 4],
    output logic                 out_singular
);

  // Entries of h: 0 xx, 1 xy, 2 yy, 3 xa, 4 ya, 5 aa, 6 xb, 7 yb, 8 ab, 9 bb.
  // Times are cycles after in_valid.
  localparam int unsigned Latency = 78;

  logic [Latency:0] v;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v[Latency:1] <= '0;
    end else begin
      v[Latency:1] <= v[Latency-1:0];
    end
  end
  assign v[0] = in_valid;
  assign out_valid = v[Latency];

  // Operands of the first column, held until they are used
  logic signed [HW-1:0] h1_13, h3_13, h6_13;
  logic signed [VW-1:0] b0_13;
  logic signed [HW-1:0] h1_15, h3_15, h6_15;
  logic signed [VW-1:0] b0_15;
  logic signed [HW-1:0] h2_15, h4_15, h5_15, h7_15, h8_15, h9_15;
  logic signed [VW-1:0] b1_15, b2_15, b3_15;
  logic signed [HW-1:0] h2_18, h5_36, h9_54;

  pxt_fit_delay #(
      .Width(3 * HW + VW),
      .Depth(13)
  ) u_d13 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[0]),
      .in_data({h[1], h[3], h[6], b[0]}),
      .out_data({h1_13, h3_13, h6_13, b0_13})
  );

  pxt_fit_delay #(
      .Width(3 * HW + VW),
      .Depth(2)
  ) u_d15a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[13]),
      .in_data({h1_13, h3_13, h6_13, b0_13}),
      .out_data({h1_15, h3_15, h6_15, b0_15})
  );

  pxt_fit_delay #(
      .Width(6 * HW + 3 * VW),
      .Depth(15)
  ) u_d15b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[0]),
      .in_data({h[2], h[4], h[5], h[7], h[8], h[9], b[1], b[2], b[3]}),
      .out_data({h2_15, h4_15, h5_15, h7_15, h8_15, h9_15, b1_15, b2_15, b3_15})
  );

  pxt_fit_delay #(
      .Width(HW),
      .Depth(3)
  ) u_d18 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .in_data(h2_15),
      .out_data(h2_18)
  );

  pxt_fit_delay #(
      .Width(HW),
      .Depth(21)
  ) u_d36 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .in_data(h5_15),
      .out_data(h5_36)
  );

  pxt_fit_delay #(
      .Width(HW),
      .Depth(39)
  ) u_d54 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .in_data(h9_15),
      .out_data(h9_54)
  );

  // Pivot 0
  logic signed [IW-1:0] inv0, inv1, inv2, inv3;

  pxt_fit_inv #(
      .InW (HW),
      .Frac(24),
      .OutW(IW)
  ) u_inv0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[0]),
      .in_value(h[0]),
      .out_inv(inv0)
  );

  logic signed [HW-1:0] l10, l20, l30;
  logic signed [VW-1:0] z0;

  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l10 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[13]),
      .a(h1_13),
      .b(inv0),
      .p(l10)
  );
  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l20 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[13]),
      .a(h3_13),
      .b(inv0),
      .p(l20)
  );
  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l30 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[13]),
      .a(h6_13),
      .b(inv0),
      .p(l30)
  );
  pxt_fit_mul #(
      .AW(VW),
      .BW(IW),
      .Shift(24),
      .OutW(VW)
  ) u_z0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[13]),
      .a(b0_13),
      .b(inv0),
      .p(z0)
  );

  // Eliminate column 0
  logic signed [HW-1:0] d1, t21, t31, p2, q32, p3;
  logic signed [VW-1:0] y1, b2p, b3p;

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_d1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l10),
      .b(h1_15),
      .c(h2_15),
      .out(d1)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_t21 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l20),
      .b(h1_15),
      .c(h4_15),
      .out(t21)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_t31 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l30),
      .b(h1_15),
      .c(h7_15),
      .out(t31)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_p2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l20),
      .b(h3_15),
      .c(h5_15),
      .out(p2)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_q32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l30),
      .b(h3_15),
      .c(h8_15),
      .out(q32)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_p3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l30),
      .b(h6_15),
      .c(h9_15),
      .out(p3)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_y1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l10),
      .b(b0_15),
      .c(b1_15),
      .out(y1)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_b2p (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l20),
      .b(b0_15),
      .c(b2_15),
      .out(b2p)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_b3p (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .a(l30),
      .b(b0_15),
      .c(b3_15),
      .out(b3p)
  );

  // Pivot 1
  logic signed [HW-1:0] t21_31, t31_31, t21_33, t31_33;
  logic signed [VW-1:0] y1_31, y1_33;
  logic signed [HW-1:0] p2_33, q32_33, p3_33;
  logic signed [VW-1:0] b2p_33, b3p_33;

  pxt_fit_inv #(
      .InW (HW),
      .Frac(24),
      .OutW(IW)
  ) u_inv1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[18]),
      .in_value(d1),
      .out_inv(inv1)
  );

  pxt_fit_delay #(
      .Width(2 * HW + VW),
      .Depth(13)
  ) u_d31 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[18]),
      .in_data({t21, t31, y1}),
      .out_data({t21_31, t31_31, y1_31})
  );

  pxt_fit_delay #(
      .Width(2 * HW + VW),
      .Depth(2)
  ) u_d33a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[31]),
      .in_data({t21_31, t31_31, y1_31}),
      .out_data({t21_33, t31_33, y1_33})
  );

  pxt_fit_delay #(
      .Width(3 * HW + 2 * VW),
      .Depth(15)
  ) u_d33b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[18]),
      .in_data({p2, q32, p3, b2p, b3p}),
      .out_data({p2_33, q32_33, p3_33, b2p_33, b3p_33})
  );

  logic signed [HW-1:0] l21, l31;
  logic signed [VW-1:0] z1;

  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l21 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[31]),
      .a(t21_31),
      .b(inv1),
      .p(l21)
  );
  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l31 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[31]),
      .a(t31_31),
      .b(inv1),
      .p(l31)
  );
  pxt_fit_mul #(
      .AW(VW),
      .BW(IW),
      .Shift(24),
      .OutW(VW)
  ) u_z1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[31]),
      .a(y1_31),
      .b(inv1),
      .p(z1)
  );

  // Eliminate column 1
  logic signed [HW-1:0] d2, t32, p3b;
  logic signed [VW-1:0] y2, b3q;

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_d2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .a(l21),
      .b(t21_33),
      .c(p2_33),
      .out(d2)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_t32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .a(l31),
      .b(t21_33),
      .c(q32_33),
      .out(t32)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_p3b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .a(l31),
      .b(t31_33),
      .c(p3_33),
      .out(p3b)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_y2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .a(l21),
      .b(y1_33),
      .c(b2p_33),
      .out(y2)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_b3q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .a(l31),
      .b(y1_33),
      .c(b3p_33),
      .out(b3q)
  );

  // Pivot 2
  logic signed [HW-1:0] t32_49, t32_51, p3b_51;
  logic signed [VW-1:0] y2_49, y2_51, b3q_51;

  pxt_fit_inv #(
      .InW (HW),
      .Frac(24),
      .OutW(IW)
  ) u_inv2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[36]),
      .in_value(d2),
      .out_inv(inv2)
  );

  pxt_fit_delay #(
      .Width(HW + VW),
      .Depth(13)
  ) u_d49 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[36]),
      .in_data({t32, y2}),
      .out_data({t32_49, y2_49})
  );

  pxt_fit_delay #(
      .Width(HW + VW),
      .Depth(2)
  ) u_d51a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[49]),
      .in_data({t32_49, y2_49}),
      .out_data({t32_51, y2_51})
  );

  pxt_fit_delay #(
      .Width(HW + VW),
      .Depth(15)
  ) u_d51b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[36]),
      .in_data({p3b, b3q}),
      .out_data({p3b_51, b3q_51})
  );

  logic signed [HW-1:0] l32;
  logic signed [VW-1:0] z2;

  pxt_fit_mul #(
      .AW(HW),
      .BW(IW),
      .Shift(24),
      .OutW(HW)
  ) u_l32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[49]),
      .a(t32_49),
      .b(inv2),
      .p(l32)
  );
  pxt_fit_mul #(
      .AW(VW),
      .BW(IW),
      .Shift(24),
      .OutW(VW)
  ) u_z2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[49]),
      .a(y2_49),
      .b(inv2),
      .p(z2)
  );

  // Eliminate column 2
  logic signed [HW-1:0] d3;
  logic signed [VW-1:0] y3;

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (HW),
      .OutW(HW)
  ) u_d3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[51]),
      .a(l32),
      .b(t32_51),
      .c(p3b_51),
      .out(d3)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_y3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[51]),
      .a(l32),
      .b(y2_51),
      .c(b3q_51),
      .out(y3)
  );

  // Pivot 3
  logic signed [VW-1:0] y3_67;
  logic signed [VW-1:0] z3;

  pxt_fit_inv #(
      .InW (HW),
      .Frac(24),
      .OutW(IW)
  ) u_inv3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[54]),
      .in_value(d3),
      .out_inv(inv3)
  );

  pxt_fit_delay #(
      .Width(VW),
      .Depth(13)
  ) u_d67 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[54]),
      .in_data(y3),
      .out_data(y3_67)
  );

  pxt_fit_mul #(
      .AW(VW),
      .BW(IW),
      .Shift(24),
      .OutW(VW)
  ) u_z3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[67]),
      .a(y3_67),
      .b(inv3),
      .p(z3)
  );

  // Back substitution
  logic signed [HW-1:0] l10_69, l20_69, l30_69, l21_69, l31_69, l32_69;
  logic signed [HW-1:0] l10_72, l20_72, l21_72, l10_75;
  logic signed [VW-1:0] z0_69, z1_69, z2_69;
  logic signed [VW-1:0] e2, u1, u0, e1, u0b, e0;

  pxt_fit_delay #(
      .Width(3 * HW + VW),
      .Depth(54)
  ) u_d69a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[15]),
      .in_data({l10, l20, l30, z0}),
      .out_data({l10_69, l20_69, l30_69, z0_69})
  );

  pxt_fit_delay #(
      .Width(2 * HW + VW),
      .Depth(36)
  ) u_d69b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[33]),
      .in_data({l21, l31, z1}),
      .out_data({l21_69, l31_69, z1_69})
  );

  pxt_fit_delay #(
      .Width(HW + VW),
      .Depth(18)
  ) u_d69c (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[51]),
      .in_data({l32, z2}),
      .out_data({l32_69, z2_69})
  );

  pxt_fit_delay #(
      .Width(3 * HW),
      .Depth(3)
  ) u_d72 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[69]),
      .in_data({l10_69, l20_69, l21_69}),
      .out_data({l10_72, l20_72, l21_72})
  );

  pxt_fit_delay #(
      .Width(HW),
      .Depth(3)
  ) u_d75 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[72]),
      .in_data(l10_72),
      .out_data(l10_75)
  );

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_e2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[69]),
      .a(l32_69),
      .b(z3),
      .c(z2_69),
      .out(e2)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_u1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[69]),
      .a(l31_69),
      .b(z3),
      .c(z1_69),
      .out(u1)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_u0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[69]),
      .a(l30_69),
      .b(z3),
      .c(z0_69),
      .out(u0)
  );

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_e1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[72]),
      .a(l21_72),
      .b(e2),
      .c(u1),
      .out(e1)
  );
  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_u0b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[72]),
      .a(l20_72),
      .b(e2),
      .c(u0),
      .out(u0b)
  );

  pxt_fit_msub #(
      .AW  (HW),
      .BW  (VW),
      .OutW(VW)
  ) u_e0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[75]),
      .a(l10_75),
      .b(e1),
      .c(u0b),
      .out(e0)
  );

  // Line the solution up
  logic signed [VW-1:0] e1_78, e2_78, e3_78;

  pxt_fit_delay #(
      .Width(VW),
      .Depth(3)
  ) u_o1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[75]),
      .in_data(e1),
      .out_data(e1_78)
  );
  pxt_fit_delay #(
      .Width(VW),
      .Depth(6)
  ) u_o2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[72]),
      .in_data(e2),
      .out_data(e2_78)
  );
  pxt_fit_delay #(
      .Width(VW),
      .Depth(9)
  ) u_o3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[69]),
      .in_data(z3),
      .out_data(e3_78)
  );

  assign d[0] = e0;
  assign d[1] = e1_78;
  assign d[2] = e2_78;
  assign d[3] = e3_78;

  // Pivot tests: D <= H / 4096 on the scaled diagonal
  logic sing1_q, sing2_q, sing3_q;
  logic sing1_d, sing2_d, sing3_d;

  always_ff @(posedge clk) begin
    if (v[18]) begin
      sing1_q <= d1 <= (h2_18 >>> 12);
    end
    if (v[36]) begin
      sing2_q <= d2 <= (h5_36 >>> 12);
    end
    if (v[54]) begin
      sing3_q <= d3 <= (h9_54 >>> 12);
    end
  end

  pxt_fit_delay #(
      .Width(1),
      .Depth(59)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[19]),
      .in_data(sing1_q),
      .out_data(sing1_d)
  );
  pxt_fit_delay #(
      .Width(1),
      .Depth(41)
  ) u_s2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[37]),
      .in_data(sing2_q),
      .out_data(sing2_d)
  );
  pxt_fit_delay #(
      .Width(1),
      .Depth(23)
  ) u_s3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v[55]),
      .in_data(sing3_q),
      .out_data(sing3_d)
  );

  assign out_singular = sing1_d || sing2_d || sing3_d;

endmodule
