// Time-shared LDL-transpose solve and parameter update

module pxt_fit_solve
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         round_start,
    input  logic                         sys_valid,
    input  pxt_fit_sys_t                 sys,
    input  pxt_fit_own_t                 sys_own,
    input  logic           [MaxIons-1:0] damp_ion,
    input  logic           [       15:0] converge_threshold,
    input  logic           [ WidthW-1:0] win_width,
    input  logic           [HeightW-1:0] win_height,
    output logic                         upd_valid,
    output logic           [IonIdxW-1:0] upd_ion,
    output pxt_fit_param_t               upd_param,
    output logic                         upd_converged,
    output logic                         upd_clipped
);

  // A system enters on the first cycle of a period and is at offset k when
  // at[k] is set. Every unit below serves at most one offset of each residue
  // modulo the period, so the systems in flight never meet on a unit.
  localparam int unsigned Period = 5;
  localparam int unsigned Last = 89;
  localparam int unsigned AtW = Last + 1;
  localparam int unsigned HW = 32;
  localparam int unsigned VW = 40;
  localparam int unsigned IW = 42;
  localparam int unsigned StepW = 20;
  localparam int unsigned ParStepW = 26;
  localparam int unsigned NumMacs = 7;
  localparam int unsigned MantW = 24;
  localparam int unsigned RecipW = MantW + 2;
  localparam int unsigned AProdW = 39;
  localparam int unsigned WideW = 80;

  typedef logic signed [7:0] shift_t;
  typedef logic signed [HW-1:0] h_t;
  typedef logic signed [VW-1:0] v_t;
  typedef logic signed [IW-1:0] inv_t;

  typedef struct packed {
    pxt_fit_sys_t sys;
    pxt_fit_own_t own;
  } entry_t;

  typedef struct packed {
    logic [IonIdxW-1:0] ion;
    pxt_fit_param_t     param;
  } ion_t;

  // Stage of a hold that carries a value from offset from to offset t
  function automatic int unsigned slot(input int unsigned from, input int unsigned t);
    return (t - from) / Period;
  endfunction

  // Shift left by s (right when negative) and saturate to w bits. The range
  // is symmetric, so that the magnitude of a saturated step still fits.
  function automatic logic signed [79:0] shift_sat(input logic signed [79:0] v, input shift_t s,
                                                   input int unsigned w);
    logic signed [127:0] wide;
    logic signed [127:0] hi;
    logic signed [127:0] lo;
    hi   = (128'sd1 <<< (w - 1)) - 1;
    lo   = -hi;
    wide = 128'(v);
    if (s > 8'sd47) begin
      wide = (v > 0) ? hi : (v < 0) ? lo : '0;
    end else if (s >= 0) begin
      wide = wide <<< s;
    end else begin
      wide = wide >>> (-s);
    end
    if (wide > hi) wide = hi;
    if (wide < lo) wide = lo;
    return 80'(wide);
  endfunction

  // The same in two steps. A left shift beyond w saturates every value but
  // zero, so the shift stops there and the limit follows in the next stage.
  function automatic logic signed [WideW-1:0] shift_part(input logic signed [MacOutW-1:0] v,
                                                         input shift_t s, input int unsigned w);
    if (s >= 0) begin
      return WideW'(v) <<< ((int'(s) > int'(w)) ? w : int'(s));
    end
    return WideW'(v) >>> (-int'(s));
  endfunction

  function automatic logic signed [WideW-1:0] limit_to(input logic signed [WideW-1:0] v,
                                                       input int unsigned w);
    logic signed [WideW-1:0] hi;
    hi = (WideW'(1) <<< (w - 1)) - 1;
    if (v > hi) return hi;
    if (v < -hi) return -hi;
    return v;
  endfunction

  function automatic logic [5:0] msb_of(input logic [63:0] v);
    logic [5:0] m;
    m = '0;
    for (int i = 0; i < 64; i++) begin
      if (v[i]) m = 6'(i);
    end
    return m;
  endfunction

  // Queue and entry. The row pipeline sends at most one system a period, so
  // two places always take it (checked by pxt_fit_solve_chk).
  logic [2:0] phase_q;
  logic queue_out_valid;
  logic queue_pop;
  entry_t queue_out;
  // The checker reads the queue's ready, nothing else needs it or the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  logic [1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Last:0] at;
  entry_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (round_start || phase_q == 3'(Period - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign queue_pop = queue_out_valid && (phase_q == '0);

  pxt_fifo #(
      .Width($bits(entry_t)),
      .Depth(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sys_valid),
      .in_ready (queue_in_ready),
      .in_data  ({sys, sys_own}),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at <= '0;
    end else begin
      at <= {at[Last-1:0], queue_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      in_q <= queue_out;
    end
  end

  // Column scales: diagonal of each column into [0.25, 1)
  h_t [3:0] diag;
  h_t [3:0] rhs;
  shift_t [3:0] t_q;
  logic zero0_q;
  logic damp_q;
  logic [AProdW-1:0] a_prod_q;

  assign diag = {in_q.sys.hbb, in_q.sys.haa, in_q.sys.hyy, in_q.sys.hxx};
  assign rhs  = {in_q.sys.bb, in_q.sys.ba, in_q.sys.by, in_q.sys.bx};

  // Treat a window whose own shape energy (haa) is below 1/16 as singular.
  // Its shape sums in Q8.24 are then too coarse for the pivot test.
  localparam logic signed [AccW-1:0] ShapeMin = AccW'(1) <<< (ShapeFrac - 4);

  always_ff @(posedge clk) begin
    if (at[0]) begin
      zero0_q  <= (diag[0] <= 0) || (in_q.sys.haa < ShapeMin);
      damp_q   <= damp_ion[in_q.own.ion];
      a_prod_q <= AProdW'(in_q.own.param.amp) * AProdW'(in_q.own.inv_sigma);
      for (int k = 0; k < 4; k++) begin
        if (diag[k] <= 0) begin
          t_q[k] <= '0;
        end else begin
          t_q[k] <= shift_t'((23 - int'(msb_of(64'(diag[k])))) >>> 1);
        end
      end
    end
  end

  // Scale the matrix, find the size of the right-hand side
  h_t hs_q[10];
  shift_t [3:0] bmsb_q;
  logic [3:0] bzero_q;

  always_ff @(posedge clk) begin
    if (at[1]) begin
      hs_q[0] <= HW'(shift_sat(80'(in_q.sys.hxx), t_q[0] + t_q[0], HW));
      hs_q[1] <= HW'(shift_sat(80'(in_q.sys.hxy), t_q[1] + t_q[0], HW));
      hs_q[2] <= HW'(shift_sat(80'(in_q.sys.hyy), t_q[1] + t_q[1], HW));
      hs_q[3] <= HW'(shift_sat(80'(in_q.sys.hxa), t_q[2] + t_q[0], HW));
      hs_q[4] <= HW'(shift_sat(80'(in_q.sys.hya), t_q[2] + t_q[1], HW));
      hs_q[5] <= HW'(shift_sat(80'(in_q.sys.haa), t_q[2] + t_q[2], HW));
      hs_q[6] <= HW'(shift_sat(80'(in_q.sys.hxb), t_q[3] + t_q[0], HW));
      hs_q[7] <= HW'(shift_sat(80'(in_q.sys.hyb), t_q[3] + t_q[1], HW));
      hs_q[8] <= HW'(shift_sat(80'(in_q.sys.hab), t_q[3] + t_q[2], HW));
      hs_q[9] <= HW'(shift_sat(80'(in_q.sys.hbb), t_q[3] + t_q[3], HW));
      for (int k = 0; k < 4; k++) begin
        logic [HW-1:0] mag;
        mag = rhs[k][HW-1] ? HW'(-rhs[k]) : HW'(rhs[k]);
        bzero_q[k] <= rhs[k] == 0;
        bmsb_q[k]  <= shift_t'(msb_of(64'(mag))) + t_q[k];
      end
    end
  end

  // Scale the right-hand side so that its largest entry lies in [0.5, 1)
  shift_t e_now;
  shift_t e_q;
  shift_t [3:0] bshift_q;
  v_t bs_q[4];
  shift_t [3:0] base_q;

  always_comb begin
    e_now = -shift_t'(64);
    for (int k = 0; k < 4; k++) begin
      if (!bzero_q[k] && bmsb_q[k] > e_now) begin
        e_now = bmsb_q[k];
      end
    end
    e_now = (bzero_q == 4'hf) ? shift_t'(0) : e_now - shift_t'(10);
  end

  always_ff @(posedge clk) begin
    if (at[2]) begin
      e_q <= e_now;
      for (int k = 0; k < 4; k++) begin
        bshift_q[k] <= shift_t'(13) + t_q[k] - e_now;
      end
    end
    // Damping halves every step by one more place of the shifts back
    if (at[3]) begin
      for (int k = 0; k < 4; k++) begin
        bs_q[k]   <= VW'(shift_sat(80'(rhs[k]), bshift_q[k], VW));
        base_q[k] <= t_q[k] + e_q - shift_t'(damp_q);
      end
    end
  end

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
      .value(hs_q[1]),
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
      .value(hs_q[2]),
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
      .value(hs_q[3]),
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
      .value(hs_q[4]),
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
      .value(hs_q[5]),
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
      .value(hs_q[6]),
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
      .value(hs_q[7]),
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
      .value(hs_q[8]),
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
      .value(hs_q[9]),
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
      .value(bs_q[0]),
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
      .value(bs_q[1]),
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
      .value(bs_q[2]),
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
      .value(bs_q[3]),
      .held (b3_h)
  );

  // Products of the columns and of the back substitution
  h_t l10_q;
  h_t l20_q;
  h_t l30_q;
  v_t z0_q;
  h_t d1_q;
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
  h_t d2_q;
  h_t t32_q;
  h_t p3b_q;
  v_t y2_q;
  v_t b3q_q;
  h_t l32_q;
  v_t z2_q;
  h_t d3_q;
  v_t y3_q;
  v_t z3_q;
  v_t e2_q;
  v_t u1_q;
  v_t u0_q;
  v_t e1_q;
  v_t u0b_q;
  v_t e0_q;
  logic signed [MacOutW-1:0] px_q;
  logic signed [MacOutW-1:0] py_q;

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

  // Shared reciprocal: the pivots at 2, 21, 40 and 59 and a = A / sigma at 3
  logic signed [VW-1:0] rcp_value;
  logic rcp_go;
  logic rcp_pivot;
  logic [5:0] rcp_msb;
  logic rcp_norm_valid_q;
  logic [MantW-1:0] rcp_mant_q;
  logic [5:0] rcp_msb_q;
  logic rcp_valid;
  logic [RecipW-1:0] rcp_out;
  logic [5:0] rcp_msb_d;
  logic signed [IW+MantW:0] inv_wide;
  inv_t inv_sat;
  inv_t inv0_q;
  inv_t inv1_q;
  inv_t inv2_q;
  inv_t inv3_q;
  logic [RecipW-1:0] arecip_q;
  logic [5:0] amsb_q;

  always_comb begin
    rcp_value = '0;
    rcp_pivot = 1'b1;
    if (at[2]) rcp_value = VW'(hs_q[0]);
    if (at[3]) begin
      rcp_value = VW'(a_prod_q);
      rcp_pivot = 1'b0;
    end
    if (at[21]) rcp_value = VW'(d1_q);
    if (at[40]) rcp_value = VW'(d2_q);
    if (at[59]) rcp_value = VW'(d3_q);
    rcp_go  = at[2] || at[3] || at[21] || at[40] || at[59];
    rcp_msb = msb_of(64'(rcp_value));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcp_norm_valid_q <= 1'b0;
    end else begin
      rcp_norm_valid_q <= rcp_go;
    end
  end

  // Normalize to [0.5, 1). A pivot of zero or below goes as 0.5, which only
  // a singular system produces.
  always_ff @(posedge clk) begin
    if (rcp_go) begin
      if (rcp_pivot && rcp_value <= 0) begin
        rcp_mant_q <= {1'b1, {(MantW - 1) {1'b0}}};
        rcp_msb_q  <= '0;
      end else begin
        rcp_mant_q <= MantW'((64'(rcp_value) << (6'd63 - rcp_msb)) >> (64 - MantW));
        rcp_msb_q  <= rcp_msb;
      end
    end
  end

  pxt_recip #(
      .W(MantW)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rcp_norm_valid_q),
      .in_mant  (rcp_mant_q),
      .out_valid(rcp_valid),
      .out_recip(rcp_out)
  );

  pxt_fit_delay #(
      .Width(6),
      .Depth(11)
  ) u_msb_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(rcp_norm_valid_q),
      .in_data (rcp_msb_q),
      .out_data(rcp_msb_d)
  );

  // A pivot's reciprocal is (1/m) * 2^(23 - msb) in units of 2^-24
  always_comb begin
    inv_wide = (IW + MantW + 1)'({1'b0, rcp_out});
    if (rcp_msb_d <= 6'd23) begin
      inv_wide = inv_wide <<< (6'd23 - rcp_msb_d);
    end else begin
      inv_wide = inv_wide >>> (rcp_msb_d - 6'd23);
    end
    if (inv_wide > $signed((IW + MantW + 1)'({1'b0, {(IW - 1) {1'b1}}}))) begin
      inv_sat = {1'b0, {(IW - 1) {1'b1}}};
    end else begin
      inv_sat = IW'(inv_wide);
    end
  end

  // The result queue of the reciprocal is not read: uses are timed by at
  /* verilator lint_off UNUSEDSIGNAL */
  logic rcp_valid_unused;
  assign rcp_valid_unused = rcp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (at[14]) inv0_q <= inv_sat;
    if (at[15]) begin
      arecip_q <= rcp_out;
      amsb_q   <= rcp_msb_d;
    end
    if (at[33]) inv1_q <= inv_sat;
    if (at[52]) inv2_q <= inv_sat;
    if (at[71]) inv3_q <= inv_sat;
  end

  // Shifts back to the parameter scales: z / a for the positions
  logic [31:0] base_h[slot(4, 16)+1];
  shift_t sx_q;
  shift_t sy_q;
  shift_t sa_q;
  shift_t sb_q;
  logic [7:0] sx_h[slot(17, 87)+1];
  logic [7:0] sy_h[slot(17, 84)+1];
  logic [7:0] sa_h[slot(17, 78)+1];
  logic [7:0] sb_h[slot(17, 75)+1];
  logic [RecipW-1:0] arecip_h[slot(16, 84)+1];

  pxt_fit_hold #(
      .Width (32),
      .Stages(slot(4, 16)),
      .From  (4),
      .AtW   (AtW)
  ) u_base (
      .clk  (clk),
      .at   (at),
      .value(base_q),
      .held (base_h)
  );

  always_ff @(posedge clk) begin
    if (at[16]) begin
      sx_q <= shift_t'(base_h[slot(4, 16)][0*8+:8]) - shift_t'(amsb_q) + shift_t'(11);
      sy_q <= shift_t'(base_h[slot(4, 16)][1*8+:8]) - shift_t'(amsb_q) + shift_t'(11);
      sa_q <= shift_t'(base_h[slot(4, 16)][2*8+:8]) - shift_t'(18);
      sb_q <= shift_t'(base_h[slot(4, 16)][3*8+:8]) - shift_t'(18);
    end
  end

  pxt_fit_hold #(
      .Width (8),
      .Stages(slot(17, 87)),
      .From  (17),
      .AtW   (AtW)
  ) u_sx (
      .clk  (clk),
      .at   (at),
      .value(sx_q),
      .held (sx_h)
  );

  pxt_fit_hold #(
      .Width (8),
      .Stages(slot(17, 84)),
      .From  (17),
      .AtW   (AtW)
  ) u_sy (
      .clk  (clk),
      .at   (at),
      .value(sy_q),
      .held (sy_h)
  );

  pxt_fit_hold #(
      .Width (8),
      .Stages(slot(17, 78)),
      .From  (17),
      .AtW   (AtW)
  ) u_sa (
      .clk  (clk),
      .at   (at),
      .value(sa_q),
      .held (sa_h)
  );

  pxt_fit_hold #(
      .Width (8),
      .Stages(slot(17, 75)),
      .From  (17),
      .AtW   (AtW)
  ) u_sb (
      .clk  (clk),
      .at   (at),
      .value(sb_q),
      .held (sb_h)
  );

  pxt_fit_hold #(
      .Width (RecipW),
      .Stages(slot(16, 84)),
      .From  (16),
      .AtW   (AtW)
  ) u_arecip (
      .clk  (clk),
      .at   (at),
      .value(arecip_q),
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
  // Operands a and b are read at the issue time t, the operation and c at
  // t + 2, and the result is held from t + 3.
  logic signed [MacAW-1:0] mac_a[NumMacs];
  logic signed [MacBW-1:0] mac_b[NumMacs];
  logic [NumMacs-1:0] mac_go;
  pxt_fit_mac_op_e mac_op[NumMacs];
  logic signed [MacAW-1:0] mac_c[NumMacs];
  logic signed [MacOutW-1:0] mac_out[NumMacs];

  always_comb begin
    for (int u = 0; u < NumMacs; u++) begin
      mac_a[u]  = '0;
      mac_b[u]  = '0;
      mac_go[u] = 1'b0;
    end

    // Column 0
    if (at[15]) begin
      mac_a[0]  = MacAW'($signed(h1_h[slot(2, 15)]));
      mac_b[0]  = MacBW'(inv0_q);
      mac_a[2]  = MacAW'($signed(h3_h[slot(2, 15)]));
      mac_b[2]  = MacBW'(inv0_q);
      mac_a[3]  = MacAW'($signed(h6_h[slot(2, 15)]));
      mac_b[3]  = MacBW'(inv0_q);
      mac_a[4]  = MacAW'($signed(b0_h[slot(4, 15)]));
      mac_b[4]  = MacBW'(inv0_q);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
    end
    if (at[18]) begin
      mac_a[0]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[0]  = MacBW'(l10_q);
      mac_a[3]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[3]  = MacBW'(l20_q);
      mac_a[4]  = MacAW'($signed(h1_h[slot(2, 18)]));
      mac_b[4]  = MacBW'(l30_q);
      mac_a[5]  = MacAW'($signed(h3_h[slot(2, 18)]));
      mac_b[5]  = MacBW'(l20_q);
      mac_a[6]  = MacAW'($signed(h3_h[slot(2, 18)]));
      mac_b[6]  = MacBW'(l30_q);
      mac_go[0] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[19]) begin
      mac_a[3]  = MacAW'($signed(b0_h[slot(4, 19)]));
      mac_b[3]  = MacBW'(l10_q);
      mac_a[4]  = MacAW'($signed(b0_h[slot(4, 19)]));
      mac_b[4]  = MacBW'(l20_q);
      mac_a[5]  = MacAW'($signed(b0_h[slot(4, 19)]));
      mac_b[5]  = MacBW'(l30_q);
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
    end
    if (at[22]) begin
      mac_a[6]  = MacAW'($signed(h6_h[slot(2, 22)]));
      mac_b[6]  = MacBW'(l30_q);
      mac_go[6] = 1'b1;
    end

    // Column 1
    if (at[34]) begin
      mac_a[0]  = MacAW'($signed(t21_h[slot(21, 34)]));
      mac_b[0]  = MacBW'(inv1_q);
      mac_a[6]  = MacAW'($signed(t31_h[slot(21, 34)]));
      mac_b[6]  = MacBW'(inv1_q);
      mac_go[0] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[35]) begin
      mac_a[5]  = MacAW'($signed(y1_h[slot(22, 35)]));
      mac_b[5]  = MacBW'(inv1_q);
      mac_go[5] = 1'b1;
    end
    if (at[37]) begin
      mac_a[0]  = MacAW'($signed(t21_h[slot(21, 37)]));
      mac_b[0]  = MacBW'(l21_q);
      mac_a[2]  = MacAW'($signed(t21_h[slot(21, 37)]));
      mac_b[2]  = MacBW'(l31_q);
      mac_a[3]  = MacAW'($signed(t31_h[slot(21, 37)]));
      mac_b[3]  = MacBW'(l31_q);
      mac_a[4]  = MacAW'($signed(y1_h[slot(22, 37)]));
      mac_b[4]  = MacBW'(l21_q);
      mac_a[5]  = MacAW'($signed(y1_h[slot(22, 37)]));
      mac_b[5]  = MacBW'(l31_q);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
      mac_go[5] = 1'b1;
    end

    // Column 2
    if (at[53]) begin
      mac_a[1]  = MacAW'($signed(t32_h[slot(40, 53)]));
      mac_b[1]  = MacBW'(inv2_q);
      mac_go[1] = 1'b1;
    end
    if (at[55]) begin
      mac_a[6]  = MacAW'($signed(y2_h[slot(40, 55)]));
      mac_b[6]  = MacBW'(inv2_q);
      mac_go[6] = 1'b1;
    end
    if (at[56]) begin
      mac_a[0]  = MacAW'($signed(t32_h[slot(40, 56)]));
      mac_b[0]  = MacBW'(l32_q);
      mac_a[2]  = MacAW'($signed(y2_h[slot(40, 56)]));
      mac_b[2]  = MacBW'(l32_q);
      mac_go[0] = 1'b1;
      mac_go[2] = 1'b1;
    end

    // Column 3 and the back substitution
    if (at[72]) begin
      mac_a[1]  = MacAW'($signed(y3_h[slot(59, 72)]));
      mac_b[1]  = MacBW'(inv3_q);
      mac_go[1] = 1'b1;
    end
    if (at[75]) begin
      mac_a[1]  = MacAW'(z3_q);
      mac_b[1]  = MacBW'($signed(l32_h[slot(56, 75)]));
      mac_go[1] = 1'b1;
    end
    if (at[76]) begin
      mac_a[3]  = MacAW'(z3_q);
      mac_b[3]  = MacBW'($signed(l31_h[slot(37, 76)]));
      mac_a[4]  = MacAW'(z3_q);
      mac_b[4]  = MacBW'($signed(l30_h[slot(18, 76)]));
      mac_go[3] = 1'b1;
      mac_go[4] = 1'b1;
    end
    if (at[78]) begin
      mac_a[2]  = MacAW'(e2_q);
      mac_b[2]  = MacBW'($signed(l21_h[slot(37, 78)]));
      mac_go[2] = 1'b1;
    end
    if (at[79]) begin
      mac_a[2]  = MacAW'(e2_q);
      mac_b[2]  = MacBW'($signed(l20_h[slot(18, 79)]));
      mac_go[2] = 1'b1;
    end
    if (at[81]) begin
      mac_a[1]  = MacAW'(e1_q);
      mac_b[1]  = MacBW'($signed(l10_h[slot(18, 81)]));
      mac_a[6]  = MacAW'(e1_q);
      mac_b[6]  = MacBW'({1'b0, arecip_h[slot(16, 81)]});
      mac_go[1] = 1'b1;
      mac_go[6] = 1'b1;
    end
    if (at[84]) begin
      mac_a[1]  = MacAW'(e0_q);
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

  always_ff @(posedge clk) begin
    if (at[17]) begin
      l10_q <= HW'(mac_out[0]);
      l20_q <= HW'(mac_out[2]);
      l30_q <= HW'(mac_out[3]);
      z0_q  <= VW'(mac_out[4]);
    end
    if (at[20]) begin
      d1_q  <= HW'(mac_out[0]);
      t21_q <= HW'(mac_out[3]);
      t31_q <= HW'(mac_out[4]);
      p2_q  <= HW'(mac_out[5]);
      q32_q <= HW'(mac_out[6]);
    end
    if (at[21]) begin
      y1_q  <= VW'(mac_out[3]);
      b2p_q <= VW'(mac_out[4]);
      b3p_q <= VW'(mac_out[5]);
    end
    if (at[24]) p3_q <= HW'(mac_out[6]);
    if (at[36]) begin
      l21_q <= HW'(mac_out[0]);
      l31_q <= HW'(mac_out[6]);
    end
    if (at[37]) z1_q <= VW'(mac_out[5]);
    if (at[39]) begin
      d2_q  <= HW'(mac_out[0]);
      t32_q <= HW'(mac_out[2]);
      p3b_q <= HW'(mac_out[3]);
      y2_q  <= VW'(mac_out[4]);
      b3q_q <= VW'(mac_out[5]);
    end
    if (at[55]) l32_q <= HW'(mac_out[1]);
    if (at[57]) z2_q <= VW'(mac_out[6]);
    if (at[58]) begin
      d3_q <= HW'(mac_out[0]);
      y3_q <= VW'(mac_out[2]);
    end
    if (at[74]) z3_q <= VW'(mac_out[1]);
    if (at[77]) e2_q <= VW'(mac_out[1]);
    if (at[78]) begin
      u1_q <= VW'(mac_out[3]);
      u0_q <= VW'(mac_out[4]);
    end
    if (at[80]) e1_q <= VW'(mac_out[2]);
    if (at[81]) u0b_q <= VW'(mac_out[2]);
    if (at[83]) begin
      e0_q <= VW'(mac_out[1]);
      py_q <= mac_out[6];
    end
    if (at[86]) px_q <= mac_out[1];
  end

  // Pivot tests: D <= H / 4096 on the scaled diagonal
  logic [0:0] zero0_h[slot(1, 21)+1];
  logic sing1_q;
  logic [0:0] sing1_h[slot(22, 40)+1];
  logic sing2_q;
  logic [0:0] sing2_h[slot(41, 59)+1];
  logic sing3_q;
  logic [0:0] sing3_h[slot(60, Last)+1];

  pxt_fit_hold #(
      .Width (1),
      .Stages(slot(1, 21)),
      .From  (1),
      .AtW   (AtW)
  ) u_zero0 (
      .clk  (clk),
      .at   (at),
      .value(zero0_q),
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

  pxt_fit_hold #(
      .Width (1),
      .Stages(slot(60, Last)),
      .From  (60),
      .AtW   (AtW)
  ) u_sing3 (
      .clk  (clk),
      .at   (at),
      .value(sing3_q),
      .held (sing3_h)
  );

  always_ff @(posedge clk) begin
    if (at[21]) sing1_q <= zero0_h[slot(1, 21)] || (d1_q <= ($signed(h2_h[slot(2, 21)]) >>> 12));
    if (at[40]) sing2_q <= sing1_h[slot(22, 40)] || (d2_q <= ($signed(h5_h[slot(2, 40)]) >>> 12));
    if (at[59]) sing3_q <= sing2_h[slot(41, 59)] || (d3_q <= ($signed(h9_h[slot(2, 59)]) >>> 12));
  end

  // Shift the steps back to their scales and limit them
  logic signed [WideW-1:0] ab_wide_q;
  logic signed [WideW-1:0] xy_wide_q;
  logic signed [ParStepW-1:0] da_q;
  logic signed [ParStepW-1:0] db_q;
  logic signed [StepW-1:0] dx_q;
  logic signed [StepW-1:0] dy_q;

  always_ff @(posedge clk) begin
    if (at[75]) ab_wide_q <= shift_part(MacOutW'(z3_q), sb_h[slot(17, 75)], ParStepW);
    if (at[76]) db_q <= ParStepW'(limit_to(ab_wide_q, ParStepW));
    if (at[78]) ab_wide_q <= shift_part(MacOutW'(e2_q), sa_h[slot(17, 78)], ParStepW);
    if (at[79]) da_q <= ParStepW'(limit_to(ab_wide_q, ParStepW));
    if (at[84]) xy_wide_q <= shift_part(py_q, sy_h[slot(17, 84)], StepW);
    if (at[85]) dy_q <= StepW'(limit_to(xy_wide_q, StepW));
    if (at[87]) xy_wide_q <= shift_part(px_q, sx_h[slot(17, 87)], StepW);
    if (at[88]) dx_q <= StepW'(limit_to(xy_wide_q, StepW));
  end

  logic [ParStepW-1:0] da_h[slot(80, Last)+1];
  logic [ParStepW-1:0] db_h[slot(77, Last)+1];
  logic [$bits(ion_t)-1:0] own_h[slot(0, Last)+1];

  pxt_fit_hold #(
      .Width (ParStepW),
      .Stages(slot(80, Last)),
      .From  (80),
      .AtW   (AtW)
  ) u_da (
      .clk  (clk),
      .at   (at),
      .value(da_q),
      .held (da_h)
  );

  pxt_fit_hold #(
      .Width (ParStepW),
      .Stages(slot(77, Last)),
      .From  (77),
      .AtW   (AtW)
  ) u_db (
      .clk  (clk),
      .at   (at),
      .value(db_q),
      .held (db_h)
  );

  pxt_fit_hold #(
      .Width ($bits(ion_t)),
      .Stages(slot(0, Last)),
      .From  (0),
      .AtW   (AtW)
  ) u_own (
      .clk  (clk),
      .at   (at),
      .value({in_q.own.ion, in_q.own.param}),
      .held (own_h)
  );

  // Clip the position steps to one pixel, clamp to the window and limits
  localparam logic signed [StepW-1:0] OnePixel = StepW'(1 << FitPosFrac);

  logic signed [StepW-1:0] step_x;
  logic signed [StepW-1:0] step_y;
  logic signed [ParStepW-1:0] step_a;
  logic signed [ParStepW-1:0] step_b;
  logic singular;
  logic signed [StepW-1:0] clip_x;
  logic signed [StepW-1:0] clip_y;
  logic signed [FitPosW:0] new_x;
  logic signed [FitPosW:0] new_y;
  logic signed [FitPosW:0] max_x;
  logic signed [FitPosW:0] max_y;
  logic signed [ParStepW:0] new_a;
  logic signed [ParStepW:0] new_b;
  logic signed [StepW-1:0] abs_x;
  logic signed [StepW-1:0] abs_y;
  logic [23:0] limit;
  logic step_clip;
  logic pos_clip;
  ion_t now;

  assign now      = ion_t'(own_h[slot(0, Last)]);
  assign step_x   = dx_q;
  assign step_y   = dy_q;
  assign step_a   = da_h[slot(80, Last)];
  assign step_b   = db_h[slot(77, Last)];
  assign singular = sing3_h[slot(60, Last)];

  always_comb begin
    abs_x = (step_x < 0) ? -step_x : step_x;
    abs_y = (step_y < 0) ? -step_y : step_y;
    limit = {2'b0, converge_threshold, 6'b0};
    clip_x = (step_x > OnePixel) ? OnePixel : (step_x < -OnePixel) ? -OnePixel : step_x;
    clip_y = (step_y > OnePixel) ? OnePixel : (step_y < -OnePixel) ? -OnePixel : step_y;
    step_clip = (abs_x > OnePixel) || (abs_y > OnePixel);
    new_x = (FitPosW + 1)'(now.param.x) + (FitPosW + 1)'(clip_x);
    new_y = (FitPosW + 1)'(now.param.y) + (FitPosW + 1)'(clip_y);
    max_x = (FitPosW + 1)'(win_width - 1'b1) <<< FitPosFrac;
    max_y = (FitPosW + 1)'(win_height - 1'b1) <<< FitPosFrac;
    pos_clip = (new_x < 0) || (new_x > max_x) || (new_y < 0) || (new_y > max_y);
    if (new_x < 0) new_x = '0;
    if (new_x > max_x) new_x = max_x;
    if (new_y < 0) new_y = '0;
    if (new_y > max_y) new_y = max_y;
    new_a = $signed((ParStepW + 1)'({1'b0, now.param.amp})) + (ParStepW + 1)'(step_a);
    new_b = (ParStepW + 1)'(now.param.bg) + (ParStepW + 1)'(step_b);
    if (new_a < $signed((ParStepW + 1)'({1'b0, AmpMin}))) new_a = (ParStepW + 1)'({1'b0, AmpMin});
    if (new_a > $signed((ParStepW + 1)'({1'b0, AmpMax}))) new_a = (ParStepW + 1)'({1'b0, AmpMax});
    if (new_b < -(ParStepW + 1)'(1 << (BgW - 1))) new_b = -(ParStepW + 1)'(1 << (BgW - 1));
    if (new_b > (ParStepW + 1)'((1 << (BgW - 1)) - 1))
      new_b = (ParStepW + 1)'((1 << (BgW - 1)) - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= at[Last];
    end
  end

  always_ff @(posedge clk) begin
    if (at[Last]) begin
      upd_ion <= now.ion;
      if (singular) begin
        upd_param     <= now.param;
        upd_converged <= 1'b0;
        upd_clipped   <= 1'b0;
      end else begin
        upd_param.x   <= FitPosW'(new_x);
        upd_param.y   <= FitPosW'(new_y);
        upd_param.amp <= AmpW'(new_a);
        upd_param.bg  <= BgW'(new_b);
        upd_converged <= (24'(abs_x) < limit) && (24'(abs_y) < limit);
        upd_clipped   <= step_clip || pos_clip;
      end
    end
  end

endmodule
