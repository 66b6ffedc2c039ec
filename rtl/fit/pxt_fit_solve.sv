// LDL-transpose solve and parameter update

module pxt_fit_solve
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sys_valid,
    input  pxt_fit_sys_t                 sys,
    input  pxt_fit_own_t                 sys_own,
    input  logic           [       15:0] converge_threshold,
    input  logic           [ WidthW-1:0] win_width,
    input  logic           [HeightW-1:0] win_height,
    output logic                         upd_valid,
    output logic           [IonIdxW-1:0] upd_ion,
    output pxt_fit_param_t               upd_param,
    output logic                         upd_converged,
    output logic                         upd_clipped
);

  localparam int unsigned Last = 85;
  localparam int unsigned HW = 32;
  localparam int unsigned VW = 40;
  localparam int unsigned IW = 42;
  localparam int unsigned StepW = 20;
  localparam int unsigned ParStepW = 26;
  localparam int unsigned Frac = 24;

  typedef logic signed [7:0] shift_t;
  typedef logic signed [HW-1:0] h_t;
  typedef logic signed [VW-1:0] v_t;

  typedef struct packed {
    pxt_fit_own_t own;
    logic         sing0;
    shift_t       t0;
    shift_t       t1;
    shift_t       t2;
    shift_t       t3;
    shift_t       e;
  } carry_t;

  typedef struct packed {
    logic [25:0] recip;
    logic [5:0]  msb;
  } scale_t;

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

  // The same in two steps: the shift alone, which fits 88 bits for a value
  // of VW bits, then the limit, to spread it over two stages.
  localparam int unsigned WideW = 88;

  function automatic logic signed [WideW-1:0] shift_only(input logic signed [VW-1:0] v,
                                                         input shift_t s, input int unsigned w);
    logic signed [127:0] wide;
    logic signed [127:0] hi;
    hi   = (128'sd1 <<< (w - 1)) - 1;
    wide = 128'(v);
    if (s > 8'sd47) begin
      wide = (v > 0) ? hi : (v < 0) ? -hi : '0;
    end else if (s >= 0) begin
      wide = wide <<< s;
    end else begin
      wide = wide >>> (-s);
    end
    return WideW'(wide);
  endfunction

  function automatic logic signed [79:0] limit_to(input logic signed [WideW-1:0] v,
                                                  input int unsigned w);
    logic signed [WideW-1:0] hi;
    logic signed [WideW-1:0] lo;
    hi = (WideW'(1) <<< (w - 1)) - 1;
    lo = -hi;
    if (v > hi) return 80'(hi);
    if (v < lo) return 80'(lo);
    return 80'(v);
  endfunction

  function automatic logic [5:0] msb_of(input logic [63:0] v);
    logic [5:0] m;
    m = '0;
    for (int i = 0; i < 64; i++) begin
      if (v[i]) m = 6'(i);
    end
    return m;
  endfunction

  logic [Last-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-2:0], sys_valid};
    end
  end

  // Column scales: diagonal of each column into [0.25, 1)
  pxt_fit_sys_t sys_q;
  shift_t [3:0] t_q;
  logic zero0_q;
  h_t [3:0] diag;
  h_t [3:0] rhs;

  assign diag = {sys.hbb, sys.haa, sys.hyy, sys.hxx};

  // Treat a window whose own shape energy (haa) is below 1/16 as singular.
  // Its shape sums in Q8.24 are then too coarse for the pivot test.
  localparam logic signed [AccW-1:0] ShapeMin = AccW'(1) <<< (ShapeFrac - 4);

  always_ff @(posedge clk) begin
    if (sys_valid) begin
      sys_q   <= sys;
      zero0_q <= (diag[0] <= 0) || (sys.haa < ShapeMin);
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
  logic signed [HW-1:0] hs_q[10];
  h_t [3:0] b_q;
  shift_t [3:0] t_q2;
  shift_t [3:0] bmsb_q;
  logic [3:0] bzero_q;
  logic sing0_q2;

  assign rhs = {sys_q.bb, sys_q.ba, sys_q.by, sys_q.bx};

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      hs_q[0] <= HW'(shift_sat(80'(sys_q.hxx), t_q[0] + t_q[0], HW));
      hs_q[1] <= HW'(shift_sat(80'(sys_q.hxy), t_q[1] + t_q[0], HW));
      hs_q[2] <= HW'(shift_sat(80'(sys_q.hyy), t_q[1] + t_q[1], HW));
      hs_q[3] <= HW'(shift_sat(80'(sys_q.hxa), t_q[2] + t_q[0], HW));
      hs_q[4] <= HW'(shift_sat(80'(sys_q.hya), t_q[2] + t_q[1], HW));
      hs_q[5] <= HW'(shift_sat(80'(sys_q.haa), t_q[2] + t_q[2], HW));
      hs_q[6] <= HW'(shift_sat(80'(sys_q.hxb), t_q[3] + t_q[0], HW));
      hs_q[7] <= HW'(shift_sat(80'(sys_q.hyb), t_q[3] + t_q[1], HW));
      hs_q[8] <= HW'(shift_sat(80'(sys_q.hab), t_q[3] + t_q[2], HW));
      hs_q[9] <= HW'(shift_sat(80'(sys_q.hbb), t_q[3] + t_q[3], HW));
      for (int k = 0; k < 4; k++) begin
        logic [HW-1:0] mag;
        mag = rhs[k][HW-1] ? HW'(-rhs[k]) : HW'(rhs[k]);
        bzero_q[k] <= rhs[k] == 0;
        bmsb_q[k]  <= shift_t'(msb_of(64'(mag))) + t_q[k];
      end
      b_q      <= rhs;
      t_q2     <= t_q;
      sing0_q2 <= zero0_q;
    end
  end

  // Scale the right-hand side so that its largest entry lies in [0.5, 1)
  logic signed [HW-1:0] h_q3[10];
  logic signed [HW-1:0] h_q[10];
  h_t [3:0] b_q3;
  shift_t [3:0] bshift_q3;
  v_t [3:0] bs_q;
  shift_t e_now;
  carry_t carry_in;
  pxt_fit_own_t own_q;
  pxt_fit_own_t own_q2;

  always_comb begin
    e_now = -shift_t'(64);
    for (int k = 0; k < 4; k++) begin
      if (!bzero_q[k] && bmsb_q[k] > e_now) begin
        e_now = bmsb_q[k];
      end
    end
    e_now = (bzero_q == 4'hf) ? shift_t'(0) : e_now - shift_t'(10);
  end

  // Register the shifts, then apply them
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      h_q3 <= hs_q;
      b_q3 <= b_q;
      for (int k = 0; k < 4; k++) begin
        bshift_q3[k] <= shift_t'(13) + t_q2[k] - e_now;
      end
      carry_in.own   <= own_q2;
      carry_in.sing0 <= sing0_q2;
      carry_in.t0    <= t_q2[0];
      carry_in.t1    <= t_q2[1];
      carry_in.t2    <= t_q2[2];
      carry_in.t3    <= t_q2[3];
      carry_in.e     <= e_now;
    end
    if (valid_q[2]) begin
      h_q <= h_q3;
      for (int k = 0; k < 4; k++) begin
        bs_q[k] <= VW'(shift_sat(80'(b_q3[k]), bshift_q3[k], VW));
      end
    end
  end

  // Own parameters and scales wait in order beside the pipeline
  carry_t carry_out;
  scale_t scale_out;
  scale_t scale_q;
  logic carry_pop;
  logic scale_pop;
  // The pipeline pops exactly what it pushed, in order, so the queues never
  // fill or run dry and their flags are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic carry_in_ready;
  logic carry_out_valid;
  logic [5:0] carry_count;
  logic scale_in_ready;
  logic scale_out_valid;
  logic [5:0] scale_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (sys_valid) begin
      own_q <= sys_own;
    end
    if (valid_q[0]) begin
      own_q2 <= own_q;
    end
  end

  pxt_fifo #(
      .Width($bits(carry_t)),
      .Depth(32)
  ) u_carry (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[2]),
      .in_ready (carry_in_ready),
      .in_data  (carry_in),
      .out_valid(carry_out_valid),
      .out_ready(carry_pop),
      .out_data (carry_out),
      .count    (carry_count)
  );

  // Amplitude over width, a = A / sigma, and its reciprocal
  logic signed [38:0] a_prod;
  logic a_valid;
  logic [5:0] a_msb;
  logic [23:0] a_mant_q;
  logic [5:0] a_msb_q;
  logic a_norm_valid_q;
  logic a_recip_valid;
  logic [25:0] a_recip;
  logic [5:0] a_msb_d;

  pxt_fit_mul #(
      .AW   (AmpW + 1),
      .BW   (InvSigW + 1),
      .Shift(0),
      .OutW (39)
  ) u_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(sys_valid),
      .a       ({1'b0, sys_own.param.amp}),
      .b       ({1'b0, sys_own.inv_sigma}),
      .p       (a_prod)
  );

  assign a_valid = valid_q[1];
  assign a_msb   = msb_of(64'(a_prod));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_norm_valid_q <= 1'b0;
    end else begin
      a_norm_valid_q <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      a_mant_q <= 24'((64'(a_prod) << (6'd63 - a_msb)) >> 40);
      a_msb_q  <= a_msb;
    end
  end

  pxt_recip #(
      .W(24)
  ) u_a_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a_norm_valid_q),
      .in_mant  (a_mant_q),
      .out_valid(a_recip_valid),
      .out_recip(a_recip)
  );

  pxt_fit_delay #(
      .Width(6),
      .Depth(11)
  ) u_a_msb_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(a_norm_valid_q),
      .in_data (a_msb_q),
      .out_data(a_msb_d)
  );

  pxt_fifo #(
      .Width($bits(scale_t)),
      .Depth(32)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a_recip_valid),
      .in_ready (scale_in_ready),
      .in_data  ({a_recip, a_msb_d}),
      .out_valid(scale_out_valid),
      .out_ready(scale_pop),
      .out_data (scale_out),
      .count    (scale_count)
  );

  // Solve the scaled system
  logic signed [VW-1:0] bs_arr[4];
  logic ldl_valid;
  logic signed [VW-1:0] step[4];
  logic ldl_singular;

  assign carry_pop = ldl_valid;

  // Take the scale a cycle ahead of its step, so that the queue's read
  // multiplexer does not feed the multipliers directly
  assign scale_pop = valid_q[Last-5];

  always_ff @(posedge clk) begin
    if (scale_pop) begin
      scale_q <= scale_out;
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      bs_arr[k] = bs_q[k];
    end
  end

  pxt_fit_ldl #(
      .HW(HW),
      .VW(VW),
      .IW(IW)
  ) u_ldl (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q[3]),
      .h           (h_q),
      .b           (bs_arr),
      .out_valid   (ldl_valid),
      .d           (step),
      .out_singular(ldl_singular)
  );

  // Position steps: z / a
  logic signed [55:0] px_prod;
  logic signed [55:0] py_prod;

  pxt_fit_mul #(
      .AW   (VW),
      .BW   (27),
      .Shift(Frac),
      .OutW (56)
  ) u_px (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(ldl_valid),
      .a       (step[0]),
      .b       ({1'b0, scale_q.recip}),
      .p       (px_prod)
  );

  pxt_fit_mul #(
      .AW   (VW),
      .BW   (27),
      .Shift(Frac),
      .OutW (56)
  ) u_py (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(ldl_valid),
      .a       (step[1]),
      .b       ({1'b0, scale_q.recip}),
      .p       (py_prod)
  );

  carry_t carry_r1;
  logic [IonIdxW-1:0] ion_r2;
  logic [IonIdxW-1:0] ion_r3;
  pxt_fit_param_t param_r2;
  pxt_fit_param_t param_r3;
  logic [5:0] amsb_r1;
  shift_t shift_x;
  shift_t shift_y;
  logic signed [VW-1:0] pa_r1;
  logic signed [WideW-1:0] pa_r2;
  logic signed [VW-1:0] pb_r1;
  logic signed [WideW-1:0] pb_r2;
  logic sing_r1;
  logic sing_r2;
  logic sing_r3;
  logic signed [StepW-1:0] dx_r3;
  logic signed [StepW-1:0] dy_r3;
  logic signed [ParStepW-1:0] da_r3;
  logic signed [ParStepW-1:0] db_r3;

  always_ff @(posedge clk) begin
    if (ldl_valid) begin
      carry_r1 <= carry_out;
      amsb_r1  <= scale_q.msb;
      pa_r1    <= step[2];
      pb_r1    <= step[3];
      sing_r1  <= ldl_singular;
    end
    // Shift the amplitude and background steps back, limit them next cycle
    if (valid_q[Last-3]) begin
      ion_r2   <= carry_r1.own.ion;
      param_r2 <= carry_r1.own.param;
      pa_r2    <= shift_only(pa_r1, carry_r1.t2 + carry_r1.e - shift_t'(18), ParStepW);
      pb_r2    <= shift_only(pb_r1, carry_r1.t3 + carry_r1.e - shift_t'(18), ParStepW);
      sing_r2  <= sing_r1 || carry_r1.sing0;
    end
  end

  // Undo the position scales, z / a
  assign shift_x = carry_r1.t0 + carry_r1.e - shift_t'(amsb_r1) + shift_t'(11);
  assign shift_y = carry_r1.t1 + carry_r1.e - shift_t'(amsb_r1) + shift_t'(11);

  pxt_fit_unscale #(
      .InW (56),
      .OutW(StepW)
  ) u_unscale_x (
      .clk        (clk),
      .shift_valid(valid_q[Last-3]),
      .shift      (shift_x),
      .value_valid(valid_q[Last-2]),
      .value      (px_prod),
      .out        (dx_r3)
  );

  pxt_fit_unscale #(
      .InW (56),
      .OutW(StepW)
  ) u_unscale_y (
      .clk        (clk),
      .shift_valid(valid_q[Last-3]),
      .shift      (shift_y),
      .value_valid(valid_q[Last-2]),
      .value      (py_prod),
      .out        (dy_r3)
  );

  // Limit the amplitude and background steps
  always_ff @(posedge clk) begin
    if (valid_q[Last-2]) begin
      da_r3    <= ParStepW'(limit_to(pa_r2, ParStepW));
      db_r3    <= ParStepW'(limit_to(pb_r2, ParStepW));
      ion_r3   <= ion_r2;
      param_r3 <= param_r2;
      sing_r3  <= sing_r2;
    end
  end

  // Clip the position steps to one pixel, clamp to the window and limits
  localparam logic signed [StepW-1:0] OnePixel = StepW'(1 << FitPosFrac);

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
  pxt_fit_param_t now;

  assign now = param_r3;

  always_comb begin
    abs_x = (dx_r3 < 0) ? -dx_r3 : dx_r3;
    abs_y = (dy_r3 < 0) ? -dy_r3 : dy_r3;
    limit = {2'b0, converge_threshold, 6'b0};
    clip_x = (dx_r3 > OnePixel) ? OnePixel : (dx_r3 < -OnePixel) ? -OnePixel : dx_r3;
    clip_y = (dy_r3 > OnePixel) ? OnePixel : (dy_r3 < -OnePixel) ? -OnePixel : dy_r3;
    step_clip = (abs_x > OnePixel) || (abs_y > OnePixel);
    new_x = (FitPosW + 1)'(now.x) + (FitPosW + 1)'(clip_x);
    new_y = (FitPosW + 1)'(now.y) + (FitPosW + 1)'(clip_y);
    max_x = (FitPosW + 1)'(win_width - 1'b1) <<< FitPosFrac;
    max_y = (FitPosW + 1)'(win_height - 1'b1) <<< FitPosFrac;
    pos_clip = (new_x < 0) || (new_x > max_x) || (new_y < 0) || (new_y > max_y);
    if (new_x < 0) new_x = '0;
    if (new_x > max_x) new_x = max_x;
    if (new_y < 0) new_y = '0;
    if (new_y > max_y) new_y = max_y;
    new_a = $signed((ParStepW + 1)'({1'b0, now.amp})) + (ParStepW + 1)'(da_r3);
    new_b = (ParStepW + 1)'(now.bg) + (ParStepW + 1)'(db_r3);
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
      upd_valid <= valid_q[Last-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Last-1]) begin
      upd_ion <= ion_r3;
      if (sing_r3) begin
        upd_param     <= now;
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
