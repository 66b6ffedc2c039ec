// Width-round parameters and micromotion estimates

module pxt_fit_motion
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Window rows as they fill a half
    input  logic                                                 fill_row,
    input  logic                                                 fill_half,
    input  logic            [      IonIdxW-1:0]                  fill_ion,
    input  logic            [   MaxSpecies-1:0][  TmplSizeW-1:0] fill_tmpl_size,
    input  logic            [       WidthW-1:0]                  fill_win_width,
    input  logic            [      HeightW-1:0]                  fill_win_height,
    input  logic            [           XW-1:0]                  fill_x,
    input  logic            [           YW-1:0]                  fill_y,
    input  logic            [     SpeciesW-1:0]                  fill_species,
    input  logic            [     TmplRowW-1:0]                  fill_row_index,
    input  logic            [  MaxTmplSize-1:0]                  fill_valid,
    // Frame being fitted
    input  logic                                                 frame_start,
    input  logic                                                 fit_half,
    input  logic            [   MaxSpecies-1:0][  PsfWidthW-1:0] psf_width,
    input  logic            [   MaxSpecies-1:0][    InvSigW-1:0] inv_sigma,
    input  logic            [      MaxIons-1:0][   SpeciesW-1:0] species,
    input  logic            [      MaxIons-1:0]                  estimated,
    input  logic                                                 last_parity,
    input  logic            [   MaxSpecies-1:0][MotionBaseW-1:0] base,
    output logic            [   MaxSpecies-1:0][       VarW-1:0] band_low,
    output logic            [   MaxSpecies-1:0][       VarW-1:0] band_high,
    // Width round, 0 in the position rounds
    input  logic            [MotionRoundsW-1:0]                  width_round,
    // Parameter reads of the column-factor unit, data a cycle later
    input  logic                                                 rd_en,
    input  logic            [      IonIdxW-1:0]                  rd_ion,
    input  pxt_fit_param_t                                       rd_param_in,
    output pxt_fit_param_t                                       rd_param,
    output pxt_fit_width_t                                       rd_width,
    // Solver results
    input  logic                                                 upd_valid,
    input  logic            [      IonIdxW-1:0]                  upd_ion,
    input  pxt_fit_param_t                                       upd_param,
    input  logic                                                 upd_converged,
    input  logic                                                 upd_clipped,
    input  logic                                                 upd_singular,
    // Output reads, estimate a cycle later
    input  logic                                                 out_rd_en,
    input  logic            [      IonIdxW-1:0]                  out_rd_ion,
    output pxt_motion_est_t                                      out_motion
);

  localparam int unsigned TableAddrW = IonIdxW + 1;
  localparam int unsigned CodeMin = 8;

  typedef struct packed {
    logic [AmpW-1:0]       amp;
    logic signed [BgW-1:0] bg;
    pxt_fit_width_t        width;
  } entry_t;

  typedef struct packed {
    logic                  species_pass;
    logic                  parity;
    logic [IonIdxW-1:0]    ion;
    logic [AmpW-1:0]       amp;
    logic signed [BgW-1:0] bg;
    logic [VarW-1:0]       sx;
    logic [VarW-1:0]       sy;
  } rsqrt_tag_t;

  // Mark invalid pixels inside both the window and the frame window
  logic [1:0][MaxIons-1:0] saturated_q;

  always_ff @(posedge clk) begin
    if (fill_row) begin
      logic signed [XW+1:0] col_x;
      logic signed [YW+1:0] row_y;
      logic [TmplSizeW-1:0] size;
      logic [TmplSizeW-2:0] half;
      logic row_inside;
      logic row_saturated;
      size = fill_tmpl_size[fill_species];
      half = (TmplSizeW - 1)'(size >> 1);
      row_y = (YW + 2)'(fill_y) - (YW + 2)'(half) + (YW + 2)'(fill_row_index);
      row_inside = (row_y >= 0) && (row_y < (YW + 2)'(fill_win_height));
      row_saturated = 1'b0;
      for (int c = 0; c < MaxTmplSize; c++) begin
        col_x = (XW + 2)'(fill_x) - (XW + 2)'(half) + (XW + 2)'(c);
        if (row_inside && TmplSizeW'(c) < size && col_x >= 0 &&
            col_x < (XW + 2)'(fill_win_width) && !fill_valid[c]) begin
          row_saturated = 1'b1;
        end
      end
      if (fill_row_index == '0) begin
        saturated_q[fill_half][fill_ion] <= row_saturated;
      end else if (row_saturated) begin
        saturated_q[fill_half][fill_ion] <= 1'b1;
      end
    end
  end

  // Square each species' width and set its band
  if (VarFrac < 2 * PsfWidthFrac ||
      2 * PsfWidthW + VarFrac - 2 * PsfWidthFrac > VarW) begin : g_bad_sigma_square
    $error("pxt_fit_motion: a squared PSF width does not fit Q.%0d in %0d bits", VarFrac, VarW);
  end

  logic [MaxSpecies-1:0][VarW-1:0] sigma_sq_q;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      for (int s = 0; s < MaxSpecies; s++) begin
        logic [PsfWidthW-1:0] code;
        code = (psf_width[s] < PsfWidthW'(CodeMin)) ? PsfWidthW'(CodeMin) : psf_width[s];
        sigma_sq_q[s] <= VarW'((VarW'(code) * VarW'(code)) << (VarFrac - 2 * PsfWidthFrac));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < MaxSpecies; s++) begin
      band_low[s]  = sigma_sq_q[s] >> WidthBandLowShift;
      band_high[s] = sigma_sq_q[s] + WidthBandHigh;
    end
  end

  // Make the inverse widths and ratios of the species at the frame start,
  // then of every width-round update. The last update of a round is written
  // RsqrtStages cycles after the solver gives it, and the next round reads
  // its first parameters nine cycles after it.
  localparam int unsigned SpeciesStepW = SpeciesCntW;

  // The pass counts species 1 to MaxSpecies, carries each index in the ion
  // field of the tag and cuts it to SpeciesW
  if (MaxSpecies >= (1 << SpeciesStepW) || MaxSpecies > (1 << SpeciesW) ||
      MaxSpecies > (1 << IonIdxW)) begin : g_bad_species_step
    $error("pxt_fit_motion: species pass cannot count %0d species", MaxSpecies);
  end

  logic [SpeciesStepW-1:0] species_step_q;
  logic species_go;
  logic rsqrt_go;
  rsqrt_tag_t rsqrt_in_tag;
  logic [VarW-1:0] rsqrt_in_x;
  logic [VarW-1:0] rsqrt_in_y;
  logic rsqrt_valid;
  rsqrt_tag_t rsqrt_tag;
  pxt_fit_axis_t rsqrt_x;
  pxt_fit_axis_t rsqrt_y;
  // The y unit follows the x unit cycle for cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic rsqrt_y_valid;
  logic rsqrt_y_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      species_step_q <= '0;
    end else if (frame_start) begin
      species_step_q <= SpeciesStepW'(1);
    end else if (species_step_q != '0) begin
      species_step_q <= (species_step_q == SpeciesStepW'(MaxSpecies)) ? '0 : species_step_q + 1'b1;
    end
  end

  assign species_go = species_step_q != '0;
  assign rsqrt_go   = species_go || (upd_valid && width_round != '0);

  always_comb begin
    rsqrt_in_tag = '0;
    if (species_go) begin
      rsqrt_in_tag.species_pass = 1'b1;
      rsqrt_in_tag.ion = IonIdxW'(species_step_q - 1'b1);
      rsqrt_in_x = sigma_sq_q[SpeciesW'(species_step_q-1'b1)];
      rsqrt_in_y = rsqrt_in_x;
    end else begin
      rsqrt_in_tag.parity = width_round[0];
      rsqrt_in_tag.ion = upd_ion;
      rsqrt_in_tag.amp = upd_param.amp;
      rsqrt_in_tag.bg = upd_param.bg;
      rsqrt_in_tag.sx = VarW'(upd_param.x);
      rsqrt_in_tag.sy = VarW'(upd_param.y);
      rsqrt_in_x = VarW'(upd_param.x);
      rsqrt_in_y = VarW'(upd_param.y);
    end
  end

  pxt_fit_rsqrt #(
      .TagW($bits(rsqrt_tag_t))
  ) u_rsqrt_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_go),
      .in_square(rsqrt_in_x),
      .in_tag   (rsqrt_in_tag),
      .out_valid(rsqrt_valid),
      .out_inv  (rsqrt_x.inv),
      .out_ratio(rsqrt_x.ratio),
      .out_shift(rsqrt_x.shift),
      .out_tag  (rsqrt_tag)
  );

  pxt_fit_rsqrt #(
      .TagW(1)
  ) u_rsqrt_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_go),
      .in_square(rsqrt_in_y),
      .in_tag   (1'b0),
      .out_valid(rsqrt_y_valid),
      .out_inv  (rsqrt_y.inv),
      .out_ratio(rsqrt_y.ratio),
      .out_shift(rsqrt_y.shift),
      .out_tag  (rsqrt_y_tag)
  );

  assign rsqrt_x.square = rsqrt_tag.sx;
  assign rsqrt_y.square = rsqrt_tag.sy;

  // Give each species its axis, with the table's inverse width, so that the
  // first width round sees exactly the model of the last position round
  logic [MaxSpecies-1:0][RatioW-1:0] sigma_ratio_q;
  logic signed [MaxSpecies-1:0][VarShiftW-1:0] sigma_shift_q;
  pxt_fit_axis_t [MaxSpecies-1:0] sigma_axis;

  always_ff @(posedge clk) begin
    if (rsqrt_valid && rsqrt_tag.species_pass) begin
      sigma_ratio_q[SpeciesW'(rsqrt_tag.ion)] <= rsqrt_x.ratio;
      sigma_shift_q[SpeciesW'(rsqrt_tag.ion)] <= rsqrt_x.shift;
    end
  end

  always_comb begin
    for (int s = 0; s < MaxSpecies; s++) begin
      sigma_axis[s] = '{
          square: sigma_sq_q[s],
          inv: inv_sigma[s],
          ratio: sigma_ratio_q[s],
          shift: sigma_shift_q[s]
      };
    end
  end

  // Follow every width-round update until the width table holds it. Entry 0
  // is the update of this cycle and entry k the one of k cycles ago, so the
  // last entry is the update whose table write is in this cycle.
  localparam int unsigned PendingDepth = RsqrtStages + 1;

  typedef struct packed {
    logic               parity;
    logic [IonIdxW-1:0] ion;
    logic [VarW-1:0]    sx;
    logic [VarW-1:0]    sy;
  } pending_t;

  logic [PendingDepth-1:0] pending_valid;
  pending_t [PendingDepth-1:0] pending;
  logic [PendingDepth-1:1] pending_valid_q;
  pending_t [PendingDepth-1:1] pending_q;

  assign pending_valid[0] = upd_valid && width_round != '0;
  assign pending[0] = '{
          parity: width_round[0],
          ion: upd_ion,
          sx: VarW'(upd_param.x),
          sy: VarW'(upd_param.y)
      };
  assign pending_valid[PendingDepth-1:1] = pending_valid_q;
  assign pending[PendingDepth-1:1] = pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q <= pending_valid[PendingDepth-2:0];
    end
  end

  always_ff @(posedge clk) begin
    pending_q <= pending[PendingDepth-2:0];
  end

  // Look up an output read among the pending updates, the newest first
  logic out_hit;
  logic [VarW-1:0] out_hit_sx;
  logic [VarW-1:0] out_hit_sy;

  always_comb begin
    out_hit    = 1'b0;
    out_hit_sx = pending[0].sx;
    out_hit_sy = pending[0].sy;
    for (int k = PendingDepth - 1; k >= 0; k--) begin
      if (pending_valid[k] && pending[k].parity == last_parity &&
          pending[k].ion == out_rd_ion) begin
        out_hit    = 1'b1;
        out_hit_sx = pending[k].sx;
        out_hit_sy = pending[k].sy;
      end
    end
  end

  // Width table, by the parity of the width round that wrote it. An output
  // read that a pending update serves leaves the table alone, because the
  // update may be written in the same cycle.
  logic table_wr_en;
  logic [TableAddrW-1:0] table_wr_addr;
  entry_t table_wr_data;
  logic table_rd_en;
  logic [TableAddrW-1:0] table_rd_addr;
  entry_t table_rd_data;
  assign table_wr_en   = rsqrt_valid && !rsqrt_tag.species_pass;
  assign table_wr_addr = {rsqrt_tag.parity, rsqrt_tag.ion};
  assign table_wr_data = '{amp: rsqrt_tag.amp, bg: rsqrt_tag.bg, width: '{x: rsqrt_x, y: rsqrt_y}};

  assign table_rd_en   = (out_rd_en && !out_hit) || (rd_en && width_round > MotionRoundsW'(1));
  assign table_rd_addr = out_rd_en ? {last_parity, out_rd_ion} : {!width_round[0], rd_ion};

  pxt_ram_1r1w #(
      .Depth(2 * MaxIons),
      .Width($bits(entry_t))
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data)
  );

  // Give an estimated ion's round w - 1 from width round 2 on, else its last
  // position round and the width of its species
  logic rd_table_q;
  logic [SpeciesW-1:0] rd_species_q;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_table_q   <= (width_round > MotionRoundsW'(1)) && estimated[rd_ion];
      rd_species_q <= species[rd_ion];
    end
  end

  always_comb begin
    rd_param = rd_param_in;
    rd_width = '{x: sigma_axis[rd_species_q], y: sigma_axis[rd_species_q]};
    if (rd_table_q) begin
      rd_param.amp = table_rd_data.amp;
      rd_param.bg  = table_rd_data.bg;
      rd_width     = table_rd_data.width;
    end
  end

  // Collect the width-round flags
  logic [MaxIons-1:0] converged_q;
  logic [MaxIons-1:0] clipped_q;
  logic [MaxIons-1:0] singular_q;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      clipped_q  <= '0;
      singular_q <= '0;
    end else if (upd_valid && width_round != '0) begin
      converged_q[upd_ion] <= upd_converged;
      clipped_q[upd_ion]   <= clipped_q[upd_ion] || upd_clipped;
      singular_q[upd_ion]  <= singular_q[upd_ion] || upd_singular;
    end
  end

  // Subtract the species' baseline, round to Q5.9
  localparam int unsigned DiffW = VarW + 2;
  localparam logic signed [DiffW-1:0] MotionMax = DiffW'((1 << (MotionW - 1)) - 1);
  localparam logic signed [DiffW-1:0] MotionMin = -DiffW'(1 << (MotionW - 1));
  localparam int unsigned ToMotion = VarFrac - MotionFrac;
  localparam int unsigned BaseToVar = VarFrac - MotionBaseFrac;

  logic [IonIdxW-1:0] out_ion_q;
  logic out_bypass_q;
  logic [VarW-1:0] bypass_sx_q;
  logic [VarW-1:0] bypass_sy_q;
  logic [VarW-1:0] out_sx;
  logic [VarW-1:0] out_sy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bypass_q <= 1'b0;
    end else if (out_rd_en) begin
      out_bypass_q <= out_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_rd_en) begin
      out_ion_q   <= out_rd_ion;
      bypass_sx_q <= out_hit_sx;
      bypass_sy_q <= out_hit_sy;
    end
  end

  assign out_sx = out_bypass_q ? bypass_sx_q : table_rd_data.width.x.square;
  assign out_sy = out_bypass_q ? bypass_sy_q : table_rd_data.width.y.square;

  function automatic logic signed [MotionW-1:0] motion_value(input logic [VarW-1:0] square,
                                                             input logic [MotionBaseW-1:0] b);
    logic signed [DiffW-1:0] diff;
    diff = DiffW'(square) - (DiffW'(b) <<< BaseToVar) + DiffW'(1 << (ToMotion - 1));
    diff = diff >>> ToMotion;
    if (diff > MotionMax) diff = MotionMax;
    if (diff < MotionMin) diff = MotionMin;
    return MotionW'(diff);
  endfunction

  always_comb begin
    logic [MotionBaseW-1:0] b;
    b = base[species[out_ion_q]];
    out_motion = '0;
    if (estimated[out_ion_q]) begin
      out_motion.vx              = motion_value(out_sx, b);
      out_motion.vy              = motion_value(out_sy, b);
      out_motion.flags.estimated = 1'b1;
      out_motion.flags.converged = converged_q[out_ion_q];
      out_motion.flags.clipped   = clipped_q[out_ion_q];
      out_motion.flags.singular  = singular_q[out_ion_q];
      out_motion.flags.saturated = saturated_q[fit_half][out_ion_q];
    end
  end

endmodule
