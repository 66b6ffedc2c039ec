// LDL-transpose factor and substitutions on the shared multiply units

module pxt_fit_ldl
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
#(
    parameter int unsigned AtW = 90
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [      AtW-1:0] at,
    input  logic signed [SolveMatW-1:0] hs      [10],
    input  logic signed [SolveVecW-1:0] bs      [ 4],
    input  logic                        zero0,
    input  logic signed [SolveInvW-1:0] inv1,
    input  logic signed [SolveInvW-1:0] inv2,
    input  logic        [  ARecipW-1:0] arecip,
    // Reciprocal of each pivot in the cycle it is made
    input  logic signed [SolveInvW-1:0] inv_next,
    output logic signed [SolveMatW-1:0] d1,
    output logic signed [SolveMatW-1:0] d2,
    output logic signed [SolveMatW-1:0] d3,
    output logic signed [SolveVecW-1:0] z3,
    output logic signed [SolveVecW-1:0] e2,
    output logic signed [  MacOutW-1:0] py,
    output logic signed [  MacOutW-1:0] px,
    output logic                        singular
);

  // Offsets are those of the solver's schedule: the scaled matrix is there
  // from 2, the right-hand side from 4, the reciprocals of the pivots from
  // 15, 34, 53 and 72 and that of a from 16
  localparam int unsigned Period = 5;
  localparam int unsigned HW = SolveMatW;
  localparam int unsigned VW = SolveVecW;
  localparam int unsigned NumMacs = 7;
  localparam int unsigned RecipW = ARecipW;

  typedef logic signed [HW-1:0] h_t;
  typedef logic signed [VW-1:0] v_t;

  function automatic int unsigned slot(input int unsigned from, input int unsigned t);
    return (t - from) / Period;
  endfunction

  // Hold the scaled system for the columns
  logic [HW-1:0] h1_h[slot(2, 18)+1];
  logic [HW-1:0] h2_h[slot(2, 21)+1];
  logic [HW-1:0] h3_h[slot(2, 18)+1];
  logic [HW-1:0] h4_h[slot(2, 20)+1];
  logic [HW-1:0] h5_h[slot(2, 40)+1];
  logic [HW-1:0] h6_h[slot(2, 22)+1];
  logic [HW-1:0] h7_h[slot(2, 20)+1];
  logic [HW-1:0] h8_h[slot(2, 20)+1];
  logic [HW-1:0] h9_h[slot(2, 59)+1];
  logic [VW-1:0] b0_h[slot(4, 19)+1];
  logic [VW-1:0] b1_h[slot(4, 21)+1];
  logic [VW-1:0] b2_h[slot(4, 21)+1];
  logic [VW-1:0] b3_h[slot(4, 21)+1];

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 18)),
      .From  (2),
      .AtW   (AtW)
  ) u_h1 (
      .clk  (clk),
      .at   (at),
      .value(hs[1]),
      .held (h1_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 21)),
      .From  (2),
      .AtW   (AtW)
  ) u_h2 (
      .clk  (clk),
      .at   (at),
      .value(hs[2]),
      .held (h2_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 18)),
      .From  (2),
      .AtW   (AtW)
  ) u_h3 (
      .clk  (clk),
      .at   (at),
      .value(hs[3]),
      .held (h3_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 20)),
      .From  (2),
      .AtW   (AtW)
  ) u_h4 (
      .clk  (clk),
      .at   (at),
      .value(hs[4]),
      .held (h4_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 40)),
      .From  (2),
      .AtW   (AtW)
  ) u_h5 (
      .clk  (clk),
      .at   (at),
      .value(hs[5]),
      .held (h5_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 22)),
      .From  (2),
      .AtW   (AtW)
  ) u_h6 (
      .clk  (clk),
      .at   (at),
      .value(hs[6]),
      .held (h6_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 20)),
      .From  (2),
      .AtW   (AtW)
  ) u_h7 (
      .clk  (clk),
      .at   (at),
      .value(hs[7]),
      .held (h7_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 20)),
      .From  (2),
      .AtW   (AtW)
  ) u_h8 (
      .clk  (clk),
      .at   (at),
      .value(hs[8]),
      .held (h8_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(2, 59)),
      .From  (2),
      .AtW   (AtW)
  ) u_h9 (
      .clk  (clk),
      .at   (at),
      .value(hs[9]),
      .held (h9_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(4, 19)),
      .From  (4),
      .AtW   (AtW)
  ) u_b0 (
      .clk  (clk),
      .at   (at),
      .value(bs[0]),
      .held (b0_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(4, 21)),
      .From  (4),
      .AtW   (AtW)
  ) u_b1 (
      .clk  (clk),
      .at   (at),
      .value(bs[1]),
      .held (b1_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(4, 21)),
      .From  (4),
      .AtW   (AtW)
  ) u_b2 (
      .clk  (clk),
      .at   (at),
      .value(bs[2]),
      .held (b2_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(4, 21)),
      .From  (4),
      .AtW   (AtW)
  ) u_b3 (
      .clk  (clk),
      .at   (at),
      .value(bs[3]),
      .held (b3_h)
  );

  // Products of the columns and of the back substitution
  h_t l10_q;
  h_t l20_q;
  h_t l30_q;
  v_t z0_q;
  h_t t21_q;
  h_t t31_q;
  h_t p2_q;
  h_t q32_q;
  h_t p3_q;
  v_t y1_q;
  v_t b2p_q;
  v_t b3p_q;
  h_t l21_q;
  h_t l31_q;
  v_t z1_q;
  h_t t32_q;
  h_t p3b_q;
  v_t y2_q;
  v_t b3q_q;
  h_t l32_q;
  v_t z2_q;
  v_t y3_q;
  v_t u1_q;
  v_t u0_q;
  v_t u0b_q;

  logic [HW-1:0] l10_h[slot(18, 81)+1];
  logic [HW-1:0] l20_h[slot(18, 79)+1];
  logic [HW-1:0] l30_h[slot(18, 76)+1];
  logic [VW-1:0] z0_h[slot(18, 78)+1];
  logic [HW-1:0] t21_h[slot(21, 37)+1];
  logic [HW-1:0] t31_h[slot(21, 37)+1];
  logic [HW-1:0] p2_h[slot(21, 39)+1];
  logic [HW-1:0] q32_h[slot(21, 39)+1];
  logic [HW-1:0] p3_h[slot(25, 39)+1];
  logic [VW-1:0] y1_h[slot(22, 37)+1];
  logic [VW-1:0] b2p_h[slot(22, 39)+1];
  logic [VW-1:0] b3p_h[slot(22, 39)+1];
  logic [HW-1:0] l21_h[slot(37, 78)+1];
  logic [HW-1:0] l31_h[slot(37, 76)+1];
  logic [VW-1:0] z1_h[slot(38, 78)+1];
  logic [HW-1:0] t32_h[slot(40, 56)+1];
  logic [HW-1:0] p3b_h[slot(40, 58)+1];
  logic [VW-1:0] y2_h[slot(40, 56)+1];
  logic [VW-1:0] b3q_h[slot(40, 58)+1];
  logic [HW-1:0] l32_h[slot(56, 75)+1];
  logic [VW-1:0] z2_h[slot(58, 77)+1];
  logic [VW-1:0] y3_h[slot(59, 72)+1];

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(18, 81)),
      .From  (18),
      .AtW   (AtW)
  ) u_l10 (
      .clk  (clk),
      .at   (at),
      .value(l10_q),
      .held (l10_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(18, 79)),
      .From  (18),
      .AtW   (AtW)
  ) u_l20 (
      .clk  (clk),
      .at   (at),
      .value(l20_q),
      .held (l20_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(18, 76)),
      .From  (18),
      .AtW   (AtW)
  ) u_l30 (
      .clk  (clk),
      .at   (at),
      .value(l30_q),
      .held (l30_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(18, 78)),
      .From  (18),
      .AtW   (AtW)
  ) u_z0 (
      .clk  (clk),
      .at   (at),
      .value(z0_q),
      .held (z0_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(21, 37)),
      .From  (21),
      .AtW   (AtW)
  ) u_t21 (
      .clk  (clk),
      .at   (at),
      .value(t21_q),
      .held (t21_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(21, 37)),
      .From  (21),
      .AtW   (AtW)
  ) u_t31 (
      .clk  (clk),
      .at   (at),
      .value(t31_q),
      .held (t31_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(21, 39)),
      .From  (21),
      .AtW   (AtW)
  ) u_p2 (
      .clk  (clk),
      .at   (at),
      .value(p2_q),
      .held (p2_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(21, 39)),
      .From  (21),
      .AtW   (AtW)
  ) u_q32 (
      .clk  (clk),
      .at   (at),
      .value(q32_q),
      .held (q32_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(25, 39)),
      .From  (25),
      .AtW   (AtW)
  ) u_p3 (
      .clk  (clk),
      .at   (at),
      .value(p3_q),
      .held (p3_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(22, 37)),
      .From  (22),
      .AtW   (AtW)
  ) u_y1 (
      .clk  (clk),
      .at   (at),
      .value(y1_q),
      .held (y1_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(22, 39)),
      .From  (22),
      .AtW   (AtW)
  ) u_b2p (
      .clk  (clk),
      .at   (at),
      .value(b2p_q),
      .held (b2p_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(22, 39)),
      .From  (22),
      .AtW   (AtW)
  ) u_b3p (
      .clk  (clk),
      .at   (at),
      .value(b3p_q),
      .held (b3p_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(37, 78)),
      .From  (37),
      .AtW   (AtW)
  ) u_l21 (
      .clk  (clk),
      .at   (at),
      .value(l21_q),
      .held (l21_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(37, 76)),
      .From  (37),
      .AtW   (AtW)
  ) u_l31 (
      .clk  (clk),
      .at   (at),
      .value(l31_q),
      .held (l31_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(38, 78)),
      .From  (38),
      .AtW   (AtW)
  ) u_z1 (
      .clk  (clk),
      .at   (at),
      .value(z1_q),
      .held (z1_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(40, 56)),
      .From  (40),
      .AtW   (AtW)
  ) u_t32 (
      .clk  (clk),
      .at   (at),
      .value(t32_q),
      .held (t32_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(40, 58)),
      .From  (40),
      .AtW   (AtW)
  ) u_p3b (
      .clk  (clk),
      .at   (at),
      .value(p3b_q),
      .held (p3b_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(40, 56)),
      .From  (40),
      .AtW   (AtW)
  ) u_y2 (
      .clk  (clk),
      .at   (at),
      .value(y2_q),
      .held (y2_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(40, 58)),
      .From  (40),
      .AtW   (AtW)
  ) u_b3q (
      .clk  (clk),
      .at   (at),
      .value(b3q_q),
      .held (b3q_h)
  );

  pxt_fit_hold #(
      .Width (HW),
      .Stages(slot(56, 75)),
      .From  (56),
      .AtW   (AtW)
  ) u_l32 (
      .clk  (clk),
      .at   (at),
      .value(l32_q),
      .held (l32_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(58, 77)),
      .From  (58),
      .AtW   (AtW)
  ) u_z2 (
      .clk  (clk),
      .at   (at),
      .value(z2_q),
      .held (z2_h)
  );

  pxt_fit_hold #(
      .Width (VW),
      .Stages(slot(59, 72)),
      .From  (59),
      .AtW   (AtW)
  ) u_y3 (
      .clk  (clk),
      .at   (at),
      .value(y3_q),
      .held (y3_h)
  );

  // Reciprocal of a for the two positions
  logic [RecipW-1:0] arecip_h[slot(16, 84)+1];

  pxt_fit_hold #(
      .Width (RecipW),
      .Stages(slot(16, 84)),
      .From  (16),
      .AtW   (AtW)
  ) u_arecip (
      .clk  (clk),
      .at   (at),
      .value(arecip),
      .held (arecip_h)
  );

  // Multiply units. Issue times by unit and residue:
  //
  //   unit  0     1     2     3     4
  //   0     l10   d3    d2    d1    l21
  //   1     e2    e0    z3    l32   px
  //   2     l20   y3    t32   e1    u0b
  //   3     l30   u1    p3b   t21   y1
  //   4     z0    u0    y2    t31   b2p
  //   5     z1    -     b3q   p2    b3p
  //   6     z2    py    p3    q32   l31
  //
  // Operands a and b are selected in the cycle before the issue time t and
  // registered in the unit, the operation and c are read at t + 2, and the
  // result is held from t + 3. An operand that a register takes in the cycle
  // of the select comes from that register's input (the _d values below),
  // and a held value from the stage that holds it in that cycle.
  logic signed [MacAW-1:0] mac_a[NumMacs];
  logic signed [MacBW-1:0] mac_b[NumMacs];
  logic [NumMacs-1:0] mac_go;
  pxt_fit_mac_op_e mac_op[NumMacs];
  logic signed [MacAW-1:0] mac_c[NumMacs];
  logic signed [MacOutW-1:0] mac_out[NumMacs];
  h_t l10_d;
  h_t l20_d;
  h_t l30_d;
  h_t l21_d;
  h_t l31_d;
  h_t l32_d;
  v_t z3_d;
  v_t e2_d;
  v_t e1_d;
  v_t e0_d;

  always_comb begin
    for (int u = 0; u < NumMacs; u++) begin
      mac_a[u]  = '0;
      mac_b[u]  = '0;
      mac_go[u] = 1'b0;
    end

    // Column 0
    if (at[14]) begin
      mac_a[0]  = MacAW'($signed(h1_h[slot(2, 15)]));
      mac_b[0]  = MacBW'(inv_next);
      mac_a[2]  = MacAW'($signed(h3_h[slot(2, 15)]));
      mac_b[2]  = MacBW'(inv_next);
      mac_a[3]  = MacAW'($signed(h6_h[slot(2, 15)]));
      mac_b[3]  = MacBW'(inv_next);
      mac_a[4]  = MacAW'($signed(b0_h[slot(4, 15)]));
      mac_b[4]  = MacBW'(inv_next);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
    end
    if (at[17]) begin
      mac_a[0]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[0]  = MacBW'(l10_d);
      mac_a[3]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[3]  = MacBW'(l20_d);
      mac_a[4]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[4]  = MacBW'(l30_d);
      mac_a[5]  = MacAW'($signed(h3_h[slot(2, 18)]));
      mac_b[5]  = MacBW'(l20_d);
      mac_a[6]  = MacAW'($signed(h3_h[slot(2, 18)]));
      mac_b[6]  = MacBW'(l30_d);
      mac_go[0] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[18]) begin
      mac_a[3]  = MacAW'($signed(b0_h[slot(4, 19)-1]));
      mac_b[3]  = MacBW'(l10_q);
      mac_a[4]  = MacAW'($signed(b0_h[slot(4, 19)-1]));
      mac_b[4]  = MacBW'(l20_q);
      mac_a[5]  = MacAW'($signed(b0_h[slot(4, 19)-1]));
      mac_b[5]  = MacBW'(l30_q);
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
    end
    if (at[21]) begin
      mac_a[6]  = MacAW'($signed(h6_h[slot(2, 22)-1]));
      mac_b[6]  = MacBW'(l30_q);
      mac_go[6] = 1'b1;
    end

    // Column 1
    if (at[33]) begin
      mac_a[0]  = MacAW'($signed(t21_h[slot(21, 34)]));
      mac_b[0]  = MacBW'(inv_next);
      mac_a[6]  = MacAW'($signed(t31_h[slot(21, 34)]));
      mac_b[6]  = MacBW'(inv_next);
      mac_go[0] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[34]) begin
      mac_a[5]  = MacAW'($signed(y1_h[slot(22, 35)]));
      mac_b[5]  = MacBW'(inv1);
      mac_go[5] = 1'b1;
    end
    if (at[36]) begin
      mac_a[0]  = MacAW'($signed(t21_h[slot(21, 37)]));
      mac_b[0]  = MacBW'(l21_d);
      mac_a[2]  = MacAW'($signed(t21_h[slot(21, 37)]));
      mac_b[2]  = MacBW'(l31_d);
      mac_a[3]  = MacAW'($signed(t31_h[slot(21, 37)]));
      mac_b[3]  = MacBW'(l31_d);
      mac_a[4]  = MacAW'($signed(y1_h[slot(22, 37)-1]));
      mac_b[4]  = MacBW'(l21_d);
      mac_a[5]  = MacAW'($signed(y1_h[slot(22, 37)-1]));
      mac_b[5]  = MacBW'(l31_d);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
    end

    // Column 2
    if (at[52]) begin
      mac_a[1]  = MacAW'($signed(t32_h[slot(40, 53)]));
      mac_b[1]  = MacBW'(inv_next);
      mac_go[1] = 1'b1;
    end
    if (at[54]) begin
      mac_a[6]  = MacAW'($signed(y2_h[slot(40, 55)-1]));
      mac_b[6]  = MacBW'(inv2);
      mac_go[6] = 1'b1;
    end
    if (at[55]) begin
      mac_a[0]  = MacAW'($signed(t32_h[slot(40, 56)]));
      mac_b[0]  = MacBW'(l32_d);
      mac_a[2]  = MacAW'($signed(y2_h[slot(40, 56)]));
      mac_b[2]  = MacBW'(l32_d);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
    end

    // Column 3 and the back substitution
    if (at[71]) begin
      mac_a[1]  = MacAW'($signed(y3_h[slot(59, 72)]));
      mac_b[1]  = MacBW'(inv_next);
      mac_go[1] = 1'b1;
    end
    if (at[74]) begin
      mac_a[1]  = MacAW'(z3_d);
      mac_b[1]  = MacBW'($signed(l32_h[slot(56, 75)]));
      mac_go[1] = 1'b1;
    end
    if (at[75]) begin
      mac_a[3]  = MacAW'(z3);
      mac_b[3]  = MacBW'($signed(l31_h[slot(37, 76)]));
      mac_a[4]  = MacAW'(z3);
      mac_b[4]  = MacBW'($signed(l30_h[slot(18, 76)]));
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
    end
    if (at[77]) begin
      mac_a[2]  = MacAW'(e2_d);
      mac_b[2]  = MacBW'($signed(l21_h[slot(37, 78)]));
      mac_go[2] = 1'b1;
    end
    if (at[78]) begin
      mac_a[2]  = MacAW'(e2);
      mac_b[2]  = MacBW'($signed(l20_h[slot(18, 79)]));
      mac_go[2] = 1'b1;
    end
    if (at[80]) begin
      mac_a[1]  = MacAW'(e1_d);
      mac_b[1]  = MacBW'($signed(l10_h[slot(18, 81)]));
      mac_a[6]  = MacAW'(e1_d);
      mac_b[6]  = MacBW'({1'b0, arecip_h[slot(16, 81)-1]});
      mac_go[1] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[83]) begin
      mac_a[1]  = MacAW'(e0_d);
      mac_b[1]  = MacBW'({1'b0, arecip_h[slot(16, 84)]});
      mac_go[1] = 1'b1;
    end
  end

  // Operation and c, two cycles after issue
  always_comb begin
    for (int u = 0; u < NumMacs; u++) begin
      mac_op[u] = MacRaw;
      mac_c[u]  = '0;
    end

    // Column 0
    if (at[17]) begin
      mac_op[0] = MacMul32;
      mac_op[2] = MacMul32;
      mac_op[3] = MacMul32;
      mac_op[4] = MacMul40;
    end
    if (at[20]) begin
      mac_op[0] = MacSub32;
      mac_c[0]  = MacAW'($signed(h2_h[slot(2, 20)]));
      mac_op[3] = MacSub32;
      mac_c[3]  = MacAW'($signed(h4_h[slot(2, 20)]));
      mac_op[4] = MacSub32;
      mac_c[4]  = MacAW'($signed(h7_h[slot(2, 20)]));
      mac_op[5] = MacSub32;
      mac_c[5]  = MacAW'($signed(h5_h[slot(2, 20)]));
      mac_op[6] = MacSub32;
      mac_c[6]  = MacAW'($signed(h8_h[slot(2, 20)]));
    end
    if (at[21]) begin
      mac_op[3] = MacSub40;
      mac_c[3]  = MacAW'($signed(b1_h[slot(4, 21)]));
      mac_op[4] = MacSub40;
      mac_c[4]  = MacAW'($signed(b2_h[slot(4, 21)]));
      mac_op[5] = MacSub40;
      mac_c[5]  = MacAW'($signed(b3_h[slot(4, 21)]));
    end
    if (at[24]) begin
      mac_op[6] = MacSub32;
      mac_c[6]  = MacAW'($signed(h9_h[slot(2, 24)]));
    end

    // Column 1
    if (at[36]) begin
      mac_op[0] = MacMul32;
      mac_op[6] = MacMul32;
    end
    if (at[37]) begin
      mac_op[5] = MacMul40;
    end
    if (at[39]) begin
      mac_op[0] = MacSub32;
      mac_c[0]  = MacAW'($signed(p2_h[slot(21, 39)]));
      mac_op[2] = MacSub32;
      mac_c[2]  = MacAW'($signed(q32_h[slot(21, 39)]));
      mac_op[3] = MacSub32;
      mac_c[3]  = MacAW'($signed(p3_h[slot(25, 39)]));
      mac_op[4] = MacSub40;
      mac_c[4]  = MacAW'($signed(b2p_h[slot(22, 39)]));
      mac_op[5] = MacSub40;
      mac_c[5]  = MacAW'($signed(b3p_h[slot(22, 39)]));
    end

    // Column 2
    if (at[55]) begin
      mac_op[1] = MacMul32;
    end
    if (at[57]) begin
      mac_op[6] = MacMul40;
    end
    if (at[58]) begin
      mac_op[0] = MacSub32;
      mac_c[0]  = MacAW'($signed(p3b_h[slot(40, 58)]));
      mac_op[2] = MacSub40;
      mac_c[2]  = MacAW'($signed(b3q_h[slot(40, 58)]));
    end

    // Column 3 and the back substitution
    if (at[74]) begin
      mac_op[1] = MacMul40;
    end
    if (at[77]) begin
      mac_op[1] = MacSub40;
      mac_c[1]  = MacAW'($signed(z2_h[slot(58, 77)]));
    end
    if (at[78]) begin
      mac_op[3] = MacSub40;
      mac_c[3]  = MacAW'($signed(z1_h[slot(38, 78)]));
      mac_op[4] = MacSub40;
      mac_c[4]  = MacAW'($signed(z0_h[slot(18, 78)]));
    end
    if (at[80]) begin
      mac_op[2] = MacSub40;
      mac_c[2]  = MacAW'(u1_q);
    end
    if (at[81]) begin
      mac_op[2] = MacSub40;
      mac_c[2]  = MacAW'(u0_q);
    end
    if (at[83]) begin
      mac_op[1] = MacSub40;
      mac_c[1]  = MacAW'(u0b_q);
    end
  end

  for (genvar u = 0; u < NumMacs; u++) begin : g_mac
    pxt_fit_mac u_mac (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(mac_go[u]),
        .a       (mac_a[u]),
        .b       (mac_b[u]),
        .op      (mac_op[u]),
        .c       (mac_c[u]),
        .out     (mac_out[u])
    );
  end

  // Take each product as its register holds it
  assign l10_d = HW'(mac_out[0]);
  assign l20_d = HW'(mac_out[2]);
  assign l30_d = HW'(mac_out[3]);
  assign l21_d = HW'(mac_out[0]);
  assign l31_d = HW'(mac_out[6]);
  assign l32_d = HW'(mac_out[1]);
  assign z3_d  = VW'(mac_out[1]);
  assign e2_d  = VW'(mac_out[1]);
  assign e1_d  = VW'(mac_out[2]);
  assign e0_d  = VW'(mac_out[1]);

  always_ff @(posedge clk) begin
    if (at[17]) begin
      l10_q <= l10_d;
      l20_q <= l20_d;
      l30_q <= l30_d;
      z0_q  <= VW'(mac_out[4]);
    end
    if (at[20]) begin
      d1 <= HW'(mac_out[0]);
      t21_q <= HW'(mac_out[3]);
      t31_q <= HW'(mac_out[4]);
      p2_q <= HW'(mac_out[5]);
      q32_q <= HW'(mac_out[6]);
    end
    if (at[21]) begin
      y1_q  <= VW'(mac_out[3]);
      b2p_q <= VW'(mac_out[4]);
      b3p_q <= VW'(mac_out[5]);
    end
    if (at[24]) p3_q <= HW'(mac_out[6]);
    if (at[36]) begin
      l21_q <= l21_d;
      l31_q <= l31_d;
    end
    if (at[37]) z1_q <= VW'(mac_out[5]);
    if (at[39]) begin
      d2 <= HW'(mac_out[0]);
      t32_q <= HW'(mac_out[2]);
      p3b_q <= HW'(mac_out[3]);
      y2_q <= VW'(mac_out[4]);
      b3q_q <= VW'(mac_out[5]);
    end
    if (at[55]) l32_q <= l32_d;
    if (at[57]) z2_q <= VW'(mac_out[6]);
    if (at[58]) begin
      d3   <= HW'(mac_out[0]);
      y3_q <= VW'(mac_out[2]);
    end
    if (at[74]) z3 <= z3_d;
    if (at[77]) e2 <= e2_d;
    if (at[78]) begin
      u1_q <= VW'(mac_out[3]);
      u0_q <= VW'(mac_out[4]);
    end
    if (at[81]) u0b_q <= VW'(mac_out[2]);
    if (at[83]) py <= mac_out[6];
    if (at[86]) px <= mac_out[1];
  end

  // Pivot tests: D <= H / 4096 on the scaled diagonal
  logic [0:0] zero0_h[slot(1, 21)+1];
  logic sing1_q;
  logic [0:0] sing1_h[slot(22, 40)+1];
  logic sing2_q;
  logic [0:0] sing2_h[slot(41, 59)+1];

  pxt_fit_hold #(
      .Width (1),
      .Stages(slot(1, 21)),
      .From  (1),
      .AtW   (AtW)
  ) u_zero0 (
      .clk  (clk),
      .at   (at),
      .value(zero0),
      .held (zero0_h)
  );

  pxt_fit_hold #(
      .Width (1),
      .Stages(slot(22, 40)),
      .From  (22),
      .AtW   (AtW)
  ) u_sing1 (
      .clk  (clk),
      .at   (at),
      .value(sing1_q),
      .held (sing1_h)
  );

  pxt_fit_hold #(
      .Width (1),
      .Stages(slot(41, 59)),
      .From  (41),
      .AtW   (AtW)
  ) u_sing2 (
      .clk  (clk),
      .at   (at),
      .value(sing2_q),
      .held (sing2_h)
  );


  always_ff @(posedge clk) begin
    if (at[21]) sing1_q <= zero0_h[slot(1, 21)] || (d1 <= ($signed(h2_h[slot(2, 21)]) >>> 12));
    if (at[40]) sing2_q <= sing1_h[slot(22, 40)] || (d2 <= ($signed(h5_h[slot(2, 40)]) >>> 12));
    if (at[59]) singular <= sing2_h[slot(41, 59)] || (d3 <= ($signed(h9_h[slot(2, 59)]) >>> 12));
  end

endmodule
