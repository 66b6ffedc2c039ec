// Fitter

module pxt_fitter
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          match_fit_valid,
    output logic          match_fit_ready,
    input  pxt_fit_beat_t match_fit_beat,
    /* verilator lint_off UNUSEDSIGNAL */
    // Shared struct, of which the fitter reads the thresholds and motion fields
    input  pxt_live_t     regs_fit_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          fit_track_valid,
    input  logic          fit_track_ready,
    output pxt_ion_beat_t fit_track_beat
);

  localparam int unsigned TableAddrW = IonIdxW + 1;

  typedef enum logic [1:0] {
    HalfEmpty,
    HalfFilling,
    HalfFull
  } half_state_e;

  typedef enum logic [2:0] {
    EngIdle,
    EngStart,
    EngRound,
    EngBarrier,
    EngOutput,
    EngDrain
  } engine_state_e;

  // Input side: two halves, filled in turn
  logic accept_q;
  half_state_e [1:0] half_state_q;
  logic fill_half_q;
  logic [1:0][IonCntW-1:0] half_count_q;
  pxt_frame_ctx_t [1:0] ctx_sof_q;
  pxt_frame_ctx_t [1:0] ctx_eof_q;
  logic [1:0][MaxIons-1:0][XW-1:0] cx_q;
  logic [1:0][MaxIons-1:0][YW-1:0] cy_q;
  logic [1:0][MaxIons-1:0][SpeciesW-1:0] species_q;
  logic take;
  logic take_row;
  logic [IonCntW-1:0] fill_count;
  pxt_fit_param_t init_param;
  pxt_fit_info_t init_info;

  assign match_fit_ready = accept_q && (half_state_q[fill_half_q] != HalfFull);
  assign take = match_fit_valid && match_fit_ready;
  assign fill_count = half_count_q[fill_half_q];
  assign take_row = take && (match_fit_beat.kind == BeatItem) &&
      (half_state_q[fill_half_q] == HalfFilling) && (fill_count < IonCntW'(MaxIons));

  // Hold the input off for the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  logic release_half;
  logic fit_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_state_q <= {HalfEmpty, HalfEmpty};
      fill_half_q  <= 1'b0;
      half_count_q <= '0;
    end else begin
      if (take) begin
        case (match_fit_beat.kind)
          BeatSof: begin
            half_state_q[fill_half_q] <= HalfFilling;
            half_count_q[fill_half_q] <= '0;
          end
          BeatItem: begin
            if (take_row && match_fit_beat.row.last) begin
              half_count_q[fill_half_q] <= fill_count + 1'b1;
            end
          end
          BeatEof: begin
            if (half_state_q[fill_half_q] == HalfFilling) begin
              half_state_q[fill_half_q] <= HalfFull;
              fill_half_q <= !fill_half_q;
            end
          end
          default: ;
        endcase
      end
      if (release_half) begin
        half_state_q[fit_half_q] <= HalfEmpty;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && match_fit_beat.kind == BeatSof) begin
      ctx_sof_q[fill_half_q] <= match_fit_beat.ctx;
    end
    if (take && match_fit_beat.kind == BeatEof) begin
      ctx_eof_q[fill_half_q] <= match_fit_beat.ctx;
    end
    if (take_row && match_fit_beat.row.row == '0) begin
      cx_q[fill_half_q][IonIdxW'(fill_count)]      <= match_fit_beat.ion.x;
      cy_q[fill_half_q][IonIdxW'(fill_count)]      <= match_fit_beat.ion.y;
      species_q[fill_half_q][IonIdxW'(fill_count)] <= match_fit_beat.ion.species;
    end
  end

  // Initial estimates and the fields passed through
  always_comb begin
    logic signed [BgW-1:0] amp_q6;
    amp_q6 = BgW'(match_fit_beat.ion.amplitude) <<< 2;
    init_param.x = FitPosW'({match_fit_beat.ion.x, {FitPosFrac{1'b0}}});
    init_param.y = FitPosW'({match_fit_beat.ion.y, {FitPosFrac{1'b0}}});
    // Compare signed, so that a negative amplitude is raised to the minimum
    init_param.amp = (amp_q6 < $signed(BgW'(AmpMin))) ? AmpMin : AmpW'(amp_q6);
    init_param.bg = BgW'(match_fit_beat.ion.background) <<< 2;
    init_info.species = match_fit_beat.ion.species;
    init_info.scores = match_fit_beat.ion.scores;
    init_info.best_score = match_fit_beat.ion.best_score;
    init_info.margin = match_fit_beat.ion.margin;
  end

  // Window rows, one RAM a half
  logic [1:0] win_en;
  logic [1:0] win_we;
  logic [1:0][WinAddrW-1:0] win_addr;
  logic [1:0][RowWordW-1:0] win_rdata;
  logic [WinAddrW-1:0] fill_addr;
  logic rows_rd_en;
  logic [WinAddrW-1:0] rows_rd_addr;

  assign fill_addr = WinAddrW'(fill_count) * WinAddrW'(MaxTmplSize) +
      WinAddrW'(match_fit_beat.row.row);

  for (genvar h = 0; h < 2; h++) begin : g_win
    always_comb begin
      if (fit_half_q == 1'(h) && half_state_q[h] == HalfFull) begin
        win_en[h]   = rows_rd_en;
        win_we[h]   = 1'b0;
        win_addr[h] = rows_rd_addr;
      end else begin
        win_en[h]   = take_row && (fill_half_q == 1'(h));
        win_we[h]   = 1'b1;
        win_addr[h] = fill_addr;
      end
    end

    pxt_ram_sp #(
        .Depth(WinRowsHalf),
        .Width(RowWordW)
    ) u_win (
        .clk  (clk),
        .en   (win_en[h]),
        .we   (win_we[h]),
        .addr (win_addr[h]),
        .wdata({match_fit_beat.row.valid, match_fit_beat.row.pix}),
        .rdata(win_rdata[h])
    );
  end

  // Initial estimates and pass-through fields, by half and ion
  logic init_rd_en;
  logic [IonIdxW-1:0] init_rd_ion;
  pxt_fit_param_t init_rd_data;
  logic info_rd_en;
  logic [IonIdxW-1:0] info_rd_ion;
  pxt_fit_info_t info_rd_data;

  pxt_ram_1r1w #(
      .Depth(2 * MaxIons),
      .Width($bits(pxt_fit_param_t))
  ) u_init (
      .clk    (clk),
      .wr_en  (take_row && match_fit_beat.row.row == '0),
      .wr_addr({fill_half_q, IonIdxW'(fill_count)}),
      .wr_data(init_param),
      .rd_en  (init_rd_en),
      .rd_addr({fit_half_q, init_rd_ion}),
      .rd_data(init_rd_data)
  );

  pxt_ram_1r1w #(
      .Depth(2 * MaxIons),
      .Width($bits(pxt_fit_info_t))
  ) u_info (
      .clk    (clk),
      .wr_en  (take_row && match_fit_beat.row.row == '0),
      .wr_addr({fill_half_q, IonIdxW'(fill_count)}),
      .wr_data(init_info),
      .rd_en  (info_rd_en),
      .rd_addr({fit_half_q, info_rd_ion}),
      .rd_data(info_rd_data)
  );

  // Frame being fitted
  engine_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Frame context, of which the engine reads the configuration it needs
  pxt_frame_ctx_t ctx_fit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IonCntW-1:0] count_q;
  logic [FitIterW-1:0] rounds_q;
  logic [FitIterW-1:0] round_q;
  logic [IonCntW-1:0] updates_q;
  logic [15:0] converge_q;
  logic [MaxSpecies-1:0][InvSigW-1:0] inv_sigma_q;
  logic round_start;
  logic frame_start;
  logic [MotionRoundsW-1:0] widths_q;
  logic [MotionRoundsW-1:0] width_q;
  logic width;
  logic [MaxSpecies-1:0] motion_enable_q;
  logic [MaxSpecies-1:0][MotionBaseW-1:0] motion_base_q;
  logic [MotionConvW-1:0] motion_converge_q;
  logic [MaxIons-1:0] all_ions;
  logic [MaxIons-1:0] estimated_q;
  logic [IonCntW-1:0] estimated_count_q;
  logic [MaxIons-1:0] take_mask;
  logic [IonCntW-1:0] round_count;
  logic skip_fit;
  logic [FitIterW-1:0] iters;

  assign ctx_fit = ctx_sof_q[fit_half_q];
  assign skip_fit = ctx_eof_q[fit_half_q].status.aborted || half_count_q[fit_half_q] == '0;
  assign iters = (ctx_fit.cfg.fit_iters == '0) ? FitIterW'(1) :
      (ctx_fit.cfg.fit_iters > FitIterW'(4)) ? FitIterW'(4) : ctx_fit.cfg.fit_iters;

  // Width rounds take the estimated ions only
  assign width = width_q != '0;
  assign take_mask = width ? estimated_q : all_ions;
  assign round_count = width ? estimated_count_q : count_q;

  always_comb begin
    for (int i = 0; i < MaxIons; i++) begin
      all_ions[i] = IonCntW'(i) < count_q;
    end
  end

  // Parameter tables: initial estimates for round 1, then by round parity.
  // The width rounds read the positions of round R and write only the width
  // table.
  logic prep_rd_en;
  logic [IonIdxW-1:0] prep_rd_ion;
  pxt_fit_param_t prep_rd_base;
  pxt_fit_param_t prep_rd_data;
  pxt_fit_width_t prep_rd_width;
  logic round_rd_en;
  logic [TableAddrW-1:0] round_rd_addr;
  pxt_fit_param_t round_rd_data;
  logic upd_valid;
  logic [IonIdxW-1:0] upd_ion;
  pxt_fit_param_t upd_param;
  logic upd_converged;
  logic upd_clipped;
  logic upd_singular;
  logic out_rd_en;
  logic [IonIdxW-1:0] out_rd_ion;

  logic init_round_q;

  assign init_rd_en   = prep_rd_en && (round_q == FitIterW'(1)) && !width;
  assign init_rd_ion  = prep_rd_ion;
  assign prep_rd_base = init_round_q ? init_rd_data : round_rd_data;

  always_ff @(posedge clk) begin
    if (prep_rd_en) begin
      init_round_q <= (round_q == FitIterW'(1)) && !width;
    end
  end

  always_comb begin
    if (state_q == EngOutput) begin
      round_rd_en   = out_rd_en;
      round_rd_addr = {rounds_q[0], out_rd_ion};
    end else if (width) begin
      round_rd_en   = prep_rd_en;
      round_rd_addr = {round_q[0], prep_rd_ion};
    end else begin
      round_rd_en   = prep_rd_en && (round_q != FitIterW'(1));
      round_rd_addr = {!round_q[0], prep_rd_ion};
    end
  end

  pxt_ram_1r1w #(
      .Depth(2 * MaxIons),
      .Width($bits(pxt_fit_param_t))
  ) u_round (
      .clk    (clk),
      .wr_en  (upd_valid && !width),
      .wr_addr({round_q[0], upd_ion}),
      .wr_data(upd_param),
      .rd_en  (round_rd_en),
      .rd_addr(round_rd_addr),
      .rd_data(round_rd_data)
  );

  logic [MaxIons-1:0] converged_q;
  logic [MaxIons-1:0] clipped_q;

  always_ff @(posedge clk) begin
    if (upd_valid && !width) begin
      converged_q[upd_ion] <= upd_converged;
      clipped_q[upd_ion]   <= upd_clipped;
    end
  end

  // Column factors, row pipeline and solver
  logic take_valid;
  logic [SetW-1:0] take_set;
  logic release_valid;
  logic [SetW-1:0] release_set;
  logic [NumSets-1:0] set_ready;
  logic [NumSets-1:0][IonIdxW-1:0] set_ion;
  logic [NumSets-1:0][TmplSizeW-1:0] set_size;
  logic [NumSets-1:0][11:0] set_row0;
  logic [NumSets-1:0][NbrCntW-1:0] set_count;
  logic [NumSets-1:0][PassCntW-1:0] set_passes;
  pxt_fit_param_t [NumSets-1:0] set_own;
  pxt_fit_width_t [NumSets-1:0] set_own_width;
  pxt_fit_factor_t [NumSets-1:0][MaxTmplSize-1:0] set_own_fx;
  pxt_fit_agx_t [NumSets-1:0][MaxTmplSize-1:0] set_own_agx;
  logic par_rd_en;
  logic [StoreAddrW-1:0] par_rd_addr;
  pxt_fit_lane_par_t [Lanes-1:0] par_rd_data;
  logic col_rd_en;
  logic [StoreAddrW-1:0] col_rd_addr;
  pxt_fit_agx_t [MaxTmplSize-1:0][Lanes-1:0] col_rd_data;
  logic nbr_valid;
  logic [IonIdxW-1:0] nbr_ion;
  logic nbr_any;
  logic sys_valid;
  pxt_fit_sys_t sys;
  pxt_fit_own_t sys_own;

  pxt_fit_prep u_prep (
      .clk          (clk),
      .rst_n        (rst_n),
      .round_start  (round_start),
      .width        (width),
      .ion_count    (count_q),
      .take_mask    (take_mask),
      .take_count   (round_count),
      .tmpl_size    (ctx_fit.cfg.tmpl_size),
      .psf_width    (ctx_fit.cfg.psf_width),
      .cx           (cx_q[fit_half_q]),
      .cy           (cy_q[fit_half_q]),
      .species      (species_q[fit_half_q]),
      .param_rd_en  (prep_rd_en),
      .param_rd_ion (prep_rd_ion),
      .param_rd_data(prep_rd_data),
      .width_rd_data(prep_rd_width),
      .nbr_valid    (nbr_valid),
      .nbr_ion      (nbr_ion),
      .nbr_any      (nbr_any),
      .take_valid   (take_valid),
      .take_set     (take_set),
      .release_valid(release_valid),
      .release_set  (release_set),
      .set_ready    (set_ready),
      .set_ion      (set_ion),
      .set_size     (set_size),
      .set_row0     (set_row0),
      .set_count    (set_count),
      .set_passes   (set_passes),
      .set_own      (set_own),
      .set_own_width(set_own_width),
      .set_own_fx   (set_own_fx),
      .set_own_agx  (set_own_agx),
      .par_rd_en    (par_rd_en),
      .par_rd_addr  (par_rd_addr),
      .par_rd_data  (par_rd_data),
      .col_rd_en    (col_rd_en),
      .col_rd_addr  (col_rd_addr),
      .col_rd_data  (col_rd_data)
  );

  pxt_fit_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .round_start  (round_start),
      .width        (width),
      .ion_count    (round_count),
      .set_ready    (set_ready),
      .set_ion      (set_ion),
      .set_size     (set_size),
      .set_row0     (set_row0),
      .set_count    (set_count),
      .set_passes   (set_passes),
      .set_own      (set_own),
      .set_own_width(set_own_width),
      .set_own_fx   (set_own_fx),
      .set_own_agx  (set_own_agx),
      .take_valid   (take_valid),
      .take_set     (take_set),
      .release_valid(release_valid),
      .release_set  (release_set),
      .par_rd_en    (par_rd_en),
      .par_rd_addr  (par_rd_addr),
      .par_rd_data  (par_rd_data),
      .col_rd_en    (col_rd_en),
      .col_rd_addr  (col_rd_addr),
      .col_rd_data  (col_rd_data),
      .win_rd_en    (rows_rd_en),
      .win_rd_addr  (rows_rd_addr),
      .win_rd_data  (win_rdata[fit_half_q]),
      .sys_valid    (sys_valid),
      .sys          (sys),
      .sys_own      (sys_own)
  );

  // Damp the steps of ions with neighbours from round 2 on. Round 1 writes
  // the flag of every ion before any of them is damped.
  logic [MaxIons-1:0] has_nbr_q;
  logic [MaxIons-1:0] damp_ion;

  always_ff @(posedge clk) begin
    if (nbr_valid) begin
      has_nbr_q[nbr_ion] <= nbr_any;
    end
  end

  always_comb begin
    for (int i = 0; i < MaxIons; i++) begin
      damp_ion[i] = width ? WidthDamp : (round_q != FitIterW'(1)) && has_nbr_q[i];
    end
  end

  logic [MaxSpecies-1:0][VarW-1:0] band_low;
  logic [MaxSpecies-1:0][VarW-1:0] band_high;
  pxt_motion_est_t out_motion;

  pxt_fit_solve u_solve (
      .clk               (clk),
      .rst_n             (rst_n),
      .round_start       (round_start),
      .sys_valid         (sys_valid),
      .sys               (sys),
      .sys_own           (sys_own),
      .damp_ion          (damp_ion),
      .converge_threshold(converge_q),
      .win_width         (ctx_fit.cfg.win_width),
      .win_height        (ctx_fit.cfg.win_height),
      .width             (width),
      .motion_converge   (motion_converge_q),
      .species           (species_q[fit_half_q]),
      .band_low          (band_low),
      .band_high         (band_high),
      .upd_valid         (upd_valid),
      .upd_ion           (upd_ion),
      .upd_param         (upd_param),
      .upd_converged     (upd_converged),
      .upd_clipped       (upd_clipped),
      .upd_singular      (upd_singular)
  );

  // Width table, inverse widths and the motion estimates

  pxt_fit_motion u_motion (
      .clk            (clk),
      .rst_n          (rst_n),
      .fill_row       (take_row),
      .fill_half      (fill_half_q),
      .fill_ion       (IonIdxW'(fill_count)),
      .fill_tmpl_size (ctx_sof_q[fill_half_q].cfg.tmpl_size),
      .fill_win_width (ctx_sof_q[fill_half_q].cfg.win_width),
      .fill_win_height(ctx_sof_q[fill_half_q].cfg.win_height),
      .fill_x         (match_fit_beat.ion.x),
      .fill_y         (match_fit_beat.ion.y),
      .fill_species   (match_fit_beat.ion.species),
      .fill_row_index (match_fit_beat.row.row),
      .fill_valid     (match_fit_beat.row.valid),
      .frame_start    (frame_start),
      .fit_half       (fit_half_q),
      .psf_width      (ctx_fit.cfg.psf_width),
      .inv_sigma      (inv_sigma_q),
      .species        (species_q[fit_half_q]),
      .estimated      (estimated_q),
      .last_parity    (widths_q[0]),
      .base           (motion_base_q),
      .band_low       (band_low),
      .band_high      (band_high),
      .width_round    (width_q),
      .rd_en          (prep_rd_en),
      .rd_ion         (prep_rd_ion),
      .rd_param_in    (prep_rd_base),
      .rd_param       (prep_rd_data),
      .rd_width       (prep_rd_width),
      .upd_valid      (upd_valid),
      .upd_ion        (upd_ion),
      .upd_param      (upd_param),
      .upd_converged  (upd_converged),
      .upd_clipped    (upd_clipped),
      .upd_singular   (upd_singular),
      .out_rd_en      (out_rd_en),
      .out_rd_ion     (out_rd_ion),
      .out_motion     (out_motion)
  );

  // Output: SOF, the ions in arrival order, EOF
  pxt_fit_out u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (state_q == EngOutput),
      .ion_count      (count_q),
      .rd_en          (out_rd_en),
      .rd_ion         (out_rd_ion),
      .pos_x          (round_rd_data.x),
      .pos_y          (round_rd_data.y),
      .info_rd_data   (info_rd_data),
      .converged      (converged_q),
      .clipped        (clipped_q),
      .motion         (out_motion),
      .ctx_sof        (ctx_sof_q[fit_half_q]),
      .ctx_eof        (ctx_eof_q[fit_half_q]),
      .fit_track_valid(fit_track_valid),
      .fit_track_ready(fit_track_ready),
      .fit_track_beat (fit_track_beat),
      .release_half   (release_half)
  );

  assign info_rd_en  = out_rd_en;
  assign info_rd_ion = out_rd_ion;

  // Frame sequence: neighbours, rounds with a barrier after each, output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= EngIdle;
      fit_half_q  <= 1'b0;
      count_q     <= '0;
      rounds_q    <= '0;
      round_q     <= '0;
      updates_q   <= '0;
      converge_q  <= '0;
      round_start <= 1'b0;
      width_q     <= '0;
      widths_q    <= '0;
    end else begin
      round_start <= 1'b0;
      if (upd_valid) begin
        updates_q <= updates_q + 1'b1;
      end
      case (state_q)
        EngIdle: begin
          if (half_state_q[fit_half_q] == HalfFull) begin
            count_q <= skip_fit ? '0 : half_count_q[fit_half_q];
            rounds_q <= iters;
            converge_q <= regs_fit_live.converge_threshold;
            widths_q   <= (regs_fit_live.motion.rounds > MotionRoundsW'(MaxMotionRounds)) ?
                MotionRoundsW'(MaxMotionRounds) : regs_fit_live.motion.rounds;
            state_q <= skip_fit ? EngOutput : EngStart;
          end
        end
        EngStart: begin
          round_start <= 1'b1;
          round_q     <= FitIterW'(1);
          width_q     <= '0;
          updates_q   <= '0;
          state_q     <= EngRound;
        end
        EngRound: begin
          if (updates_q == round_count) begin
            state_q <= EngBarrier;
          end
        end
        EngBarrier: begin
          if (round_q == rounds_q) begin
            if (width_q != widths_q && estimated_count_q != '0) begin
              round_start <= 1'b1;
              width_q     <= width_q + 1'b1;
              updates_q   <= '0;
              state_q     <= EngRound;
            end else begin
              width_q <= '0;
              state_q <= EngOutput;
            end
          end else begin
            round_start <= 1'b1;
            round_q     <= round_q + 1'b1;
            updates_q   <= '0;
            state_q     <= EngRound;
          end
        end
        EngOutput: begin
          if (release_half) begin
            fit_half_q <= !fit_half_q;
            state_q    <= EngIdle;
          end
        end
        default: state_q <= EngIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EngIdle) begin
      for (int s = 0; s < MaxSpecies; s++) begin
        inv_sigma_q[s] <= pxt_fit_tables_pkg::inv_sigma(ctx_fit.cfg.psf_width[s]);
      end
      motion_enable_q   <= regs_fit_live.motion.enable;
      motion_base_q     <= regs_fit_live.motion.base;
      motion_converge_q <= regs_fit_live.motion.converge;
    end
  end

  // Estimated ions: the frame's ions of the enabled species, when the frame
  // has width rounds
  assign frame_start = state_q == EngStart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimated_q <= '0;
    end else if (frame_start) begin
      for (int i = 0; i < MaxIons; i++) begin
        estimated_q[i] <= all_ions[i] && widths_q != '0 &&
            motion_enable_q[species_q[fit_half_q][i]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimated_count_q <= '0;
    end else begin
      logic [IonCntW-1:0] count;
      count = '0;
      for (int i = 0; i < MaxIons; i++) begin
        count = count + IonCntW'(estimated_q[i]);
      end
      estimated_count_q <= count;
    end
  end

endmodule
