// Time-shared LDL-transpose solve and parameter update

module pxt_fit_solve
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           round_start,
    input  logic                                           sys_valid,
    input  pxt_fit_sys_t                                   sys,
    input  pxt_fit_own_t                                   sys_own,
    input  logic           [    MaxIons-1:0]               damp_ion,
    input  logic           [           15:0]               converge_threshold,
    input  logic           [     WidthW-1:0]               win_width,
    input  logic           [    HeightW-1:0]               win_height,
    // Width rounds: threshold, species of every ion and band of each species
    input  logic                                           width,
    input  logic           [MotionConvW-1:0]               motion_converge,
    input  logic           [    MaxIons-1:0][SpeciesW-1:0] species,
    input  logic           [ MaxSpecies-1:0][    VarW-1:0] band_low,
    input  logic           [ MaxSpecies-1:0][    VarW-1:0] band_high,
    output logic                                           upd_valid,
    output logic           [    IonIdxW-1:0]               upd_ion,
    output pxt_fit_param_t                                 upd_param,
    output logic                                           upd_converged,
    output logic                                           upd_clipped,
    output logic                                           upd_singular
);

  // A system enters on the first cycle of a period and is at offset k when
  // at[k] is set. Every unit below serves at most one offset of each residue
  // modulo the period, so the systems in flight never meet on a unit.
  localparam int unsigned Period = 5;
  localparam int unsigned Last = 89;
  localparam int unsigned AtW = Last + 1;
  localparam int unsigned HW = SolveMatW;
  localparam int unsigned VW = SolveVecW;
  localparam int unsigned IW = SolveInvW;
  localparam int unsigned MantW = 24;
  localparam int unsigned RecipW = ARecipW;

  typedef pxt_fit_shift_t shift_t;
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

  // Queue and entry. The row pipeline sends at most one system a period, so
  // two places always take it (checked by pxt_fitter_chk).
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

  // Column scales, scaled system and a = A / sigma
  logic zero0_q;
  logic [AProdW-1:0] a_prod_q;
  h_t hs_q[10];
  v_t bs_q[4];
  shift_t [3:0] base_q;

  pxt_fit_scale u_scale (
      .clk     (clk),
      .at      (at[3:0]),
      .sys     (in_q.sys),
      .own     (in_q.own),
      .damp_ion(damp_ion),
      .zero0   (zero0_q),
      .a_prod  (a_prod_q),
      .hs      (hs_q),
      .bs      (bs_q),
      .base    (base_q)
  );

  // Pivots and results of the factor
  h_t d1_q;
  h_t d2_q;
  h_t d3_q;
  v_t z3_q;
  v_t e2_q;
  logic signed [MacOutW-1:0] py_q;
  logic signed [MacOutW-1:0] px_q;
  logic sing3_q;
  logic [0:0] sing3_h[slot(60, Last)+1];

  // Shared reciprocal: the pivots at 2, 21, 40 and 59 and a = A / sigma at 3
  logic signed [VW-1:0] rcp_value;
  logic rcp_go;
  logic rcp_pivot;
  logic [5:0] rcp_msb;
  logic rcp_norm_valid_q;
  logic [MantW-1:0] rcp_mant_q;
  logic [5:0] rcp_msb_q;
  // The schedule times every use of the reciprocal, so its valid is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic rcp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RecipW-1:0] rcp_out;
  logic [5:0] rcp_msb_d;
  logic signed [IW+MantW:0] inv_wide;
  inv_t inv_sat;
  // The multiply units register each pivot's reciprocal as an operand when
  // it is made, and read only the middle two again later
  inv_t inv1_q;
  inv_t inv2_q;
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
    rcp_msb = msb_index(64'(rcp_value));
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

  // Hold the reciprocals of a and of the middle two pivots, which the
  // multiply units read a second time
  always_ff @(posedge clk) begin
    if (at[15]) begin
      arecip_q <= rcp_out;
      amsb_q   <= rcp_msb_d;
    end
    if (at[33]) inv1_q <= inv_sat;
    if (at[52]) inv2_q <= inv_sat;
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

  // Factor and substitutions

  pxt_fit_ldl #(
      .AtW(AtW)
  ) u_ldl (
      .clk     (clk),
      .rst_n   (rst_n),
      .at      (at),
      .hs      (hs_q),
      .bs      (bs_q),
      .zero0   (zero0_q),
      .inv1    (inv1_q),
      .inv2    (inv2_q),
      .arecip  (arecip_q),
      .inv_next(inv_sat),
      .d1      (d1_q),
      .d2      (d2_q),
      .d3      (d3_q),
      .z3      (z3_q),
      .e2      (e2_q),
      .py      (py_q),
      .px      (px_q),
      .singular(sing3_q)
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

  // Own parameters and the singular flag wait for the update
  logic [$bits(ion_t)-1:0] own_h[slot(0, Last)+1];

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

  // Shift back, damp, clip and update
  ion_t own_now;
  logic [VarW-1:0] band_low_q;
  logic [VarW-1:0] band_high_q;

  assign own_now = ion_t'(own_h[slot(0, Last)]);

  always_ff @(posedge clk) begin
    if (at[Last-1]) begin
      band_low_q  <= band_low[species[own_now.ion]];
      band_high_q <= band_high[species[own_now.ion]];
    end
  end

  pxt_fit_update #(
      .AtW(AtW)
  ) u_update (
      .clk               (clk),
      .rst_n             (rst_n),
      .at                (at),
      .solve_b           (z3_q),
      .solve_a           (e2_q),
      .solve_y           (py_q),
      .solve_x           (px_q),
      .shift_b           (shift_t'(sb_h[slot(17, 75)])),
      .shift_a           (shift_t'(sa_h[slot(17, 78)])),
      .shift_y           (shift_t'(sy_h[slot(17, 84)])),
      .shift_x           (shift_t'(sx_h[slot(17, 87)])),
      .singular          (sing3_h[slot(60, Last)]),
      .ion               (own_now.ion),
      .now               (own_now.param),
      .converge_threshold(converge_threshold),
      .win_width         (win_width),
      .win_height        (win_height),
      .width             (width),
      .motion_converge   (motion_converge),
      .band_low          (band_low_q),
      .band_high         (band_high_q),
      .upd_valid         (upd_valid),
      .upd_ion           (upd_ion),
      .upd_param         (upd_param),
      .upd_converged     (upd_converged),
      .upd_clipped       (upd_clipped),
      .upd_singular      (upd_singular)
  );

endmodule
