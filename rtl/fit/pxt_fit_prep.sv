// Column factors and model parameters of the ions ahead

module pxt_fit_prep
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic round_start,
    input logic [IonCntW-1:0] ion_count,
    input logic [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size,
    input logic [MaxSpecies-1:0][InvSigW-1:0] inv_sigma,
    input logic [MaxIons-1:0][XW-1:0] cx,
    input logic [MaxIons-1:0][YW-1:0] cy,
    input logic [MaxIons-1:0][SpeciesW-1:0] species,
    input pxt_fit_nbrs_t [MaxIons-1:0] nbrs,
    input logic [IonCntW-1:0] nbrs_done,
    // Parameter table read, one cycle
    output logic param_rd_en,
    output logic [IonIdxW-1:0] param_rd_ion,
    input pxt_fit_param_t param_rd_data,
    // Sets to the row pipeline
    input logic take_valid,
    input logic [SetW-1:0] take_set,
    input logic release_valid,
    input logic [SetW-1:0] release_set,
    output logic [NumSets-1:0] set_ready,
    output logic [NumSets-1:0][IonIdxW-1:0] set_ion,
    output logic [NumSets-1:0][ModelW-1:0] set_nbrs,
    output logic [NumSets-1:0][TmplSizeW-1:0] set_size,
    output logic [NumSets-1:0][11:0] set_row0,
    output logic [NumSets-1:0][MaxModels-1:0][FitPosW-1:0] set_model_y,
    output logic [NumSets-1:0][MaxModels-1:0][AmpW-1:0] set_model_amp,
    output logic [NumSets-1:0][MaxModels-1:0][InvSigW-1:0] set_model_inv,
    output pxt_fit_param_t [NumSets-1:0] set_own,
    output logic [NumSets-1:0][MaxModels-1:0][MaxTmplSize-1:0][GW-1:0] set_gx,
    output pxt_fit_factor_t [NumSets-1:0][MaxTmplSize-1:0] set_own_fx
);

  localparam int unsigned TagW = SetW + ModelW + TmplRowW + 2;

  logic running_q;
  logic [IonCntW-1:0] count_q;
  logic [IonCntW-1:0] next_q;
  logic [NumSets-1:0] set_busy_q;
  logic feeding_q;
  logic [SetW-1:0] set_q;
  logic [IonIdxW-1:0] ion_q;
  logic [ModelW-1:0] nbrs_q;
  logic [TmplSizeW-1:0] size_q;
  logic [ModelW-1:0] model_q;
  logic [TmplRowW-1:0] col_q;
  logic signed [11:0] col0_q;
  logic [SetW-1:0] next_set;
  logic can_start;
  logic [SpeciesW-1:0] next_species;
  logic [IonIdxW-1:0] model_ion;
  logic last_feed;

  // Stage 1 and 2 of the feed: the table read, then its registered output
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_own_q;
  logic s1_last_q;
  logic [SetW-1:0] s1_set_q;
  logic [ModelW-1:0] s1_model_q;
  logic [TmplRowW-1:0] s1_col_q;
  logic signed [11:0] s1_coord_q;
  logic [InvSigW-1:0] s1_inv_q;
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_own_q;
  logic s2_last_q;
  logic [SetW-1:0] s2_set_q;
  logic [ModelW-1:0] s2_model_q;
  logic [TmplRowW-1:0] s2_col_q;
  logic signed [11:0] s2_coord_q;
  logic [InvSigW-1:0] s2_inv_q;
  pxt_fit_param_t param_q;

  logic exp_valid;
  pxt_fit_factor_t exp_factor;
  logic [TagW-1:0] exp_tag;
  logic [SetW-1:0] out_set;
  logic [ModelW-1:0] out_model;
  logic [TmplRowW-1:0] out_col;
  logic out_own;
  logic out_last;

  assign next_set = SetW'(next_q);
  assign next_species = species[IonIdxW'(next_q)];
  assign can_start = running_q && (!feeding_q || last_feed) && (next_q < count_q) &&
      !set_busy_q[next_set] && (nbrs_done > next_q);
  assign model_ion = (model_q == nbrs_q) ? ion_q : nbrs[ion_q].ion[nbr_index(model_q)];
  assign last_feed = feeding_q && (model_q == nbrs_q) && (col_q == size_q - 1'b1);

  // Walk the models and columns of one ion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= '0;
      next_q    <= '0;
      feeding_q <= 1'b0;
      set_q     <= '0;
      ion_q     <= '0;
      nbrs_q    <= '0;
      size_q    <= '0;
      model_q   <= '0;
      col_q     <= '0;
      col0_q    <= '0;
    end else begin
      if (round_start) begin
        running_q <= 1'b1;
        count_q   <= ion_count;
        next_q    <= '0;
      end else if (can_start) begin
        feeding_q <= 1'b1;
        set_q <= next_set;
        ion_q <= IonIdxW'(next_q);
        nbrs_q <= nbrs[IonIdxW'(next_q)].count;
        size_q <= tmpl_size[next_species];
        model_q <= '0;
        col_q <= '0;
        col0_q <= $signed(
            {3'b0, cx[IonIdxW'(next_q)]}
        ) - $signed(
            12'(tmpl_size[next_species] >> 1)
        );
        next_q <= next_q + 1'b1;
        if (next_q + 1'b1 == count_q) begin
          running_q <= 1'b0;
        end
      end else if (feeding_q) begin
        if (col_q == size_q - 1'b1) begin
          col_q   <= '0;
          model_q <= model_q + 1'b1;
          if (model_q == nbrs_q) begin
            feeding_q <= 1'b0;
          end
        end else begin
          col_q <= col_q + 1'b1;
        end
      end
    end
  end

  // Read the model's parameters at its first column
  assign param_rd_en  = feeding_q && (col_q == '0);
  assign param_rd_ion = model_ion;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= feeding_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feeding_q) begin
      s1_first_q <= (col_q == '0);
      s1_own_q   <= (model_q == nbrs_q);
      s1_last_q  <= last_feed;
      s1_set_q   <= set_q;
      s1_model_q <= model_q;
      s1_col_q   <= col_q;
      s1_coord_q <= col0_q + 12'(col_q);
      s1_inv_q   <= inv_sigma[species[model_ion]];
    end
    if (s1_valid_q) begin
      s2_first_q <= s1_first_q;
      s2_own_q   <= s1_own_q;
      s2_last_q  <= s1_last_q;
      s2_set_q   <= s1_set_q;
      s2_model_q <= s1_model_q;
      s2_col_q   <= s1_col_q;
      s2_coord_q <= s1_coord_q;
      s2_inv_q   <= s1_inv_q;
      if (s1_first_q) begin
        param_q <= param_rd_data;
      end
    end
  end

  // Model parameters for the row pipeline
  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_first_q) begin
      set_model_y[s2_set_q][s2_model_q]   <= param_q.y;
      set_model_amp[s2_set_q][s2_model_q] <= param_q.amp;
      set_model_inv[s2_set_q][s2_model_q] <= s2_inv_q;
      if (s2_own_q) begin
        set_own[s2_set_q] <= param_q;
      end
    end
    if (can_start) begin
      set_ion[next_set] <= IonIdxW'(next_q);
      set_nbrs[next_set] <= nbrs[IonIdxW'(next_q)].count;
      set_size[next_set] <= tmpl_size[next_species];
      set_row0[next_set] <= $signed(
          {5'b0, cy[IonIdxW'(next_q)]}
      ) - $signed(
          12'(tmpl_size[next_species] >> 1)
      );
    end
  end

  // Column factors
  pxt_fit_exp #(
      .TagW(TagW)
  ) u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (s2_valid_q),
      .in_coord    (s2_coord_q),
      .in_pos      (param_q.x),
      .in_inv_sigma(s2_inv_q),
      .in_tag      ({s2_set_q, s2_model_q, s2_col_q, s2_own_q, s2_last_q}),
      .out_valid   (exp_valid),
      .out_factor  (exp_factor),
      .out_tag     (exp_tag)
  );

  assign {out_set, out_model, out_col, out_own, out_last} = exp_tag;

  always_ff @(posedge clk) begin
    if (exp_valid) begin
      set_gx[out_set][out_model][out_col] <= exp_factor.g;
      if (out_own) begin
        set_own_fx[out_set][out_col] <= exp_factor;
      end
    end
  end

  // Set state: ready from its last factor until the row pipeline takes it,
  // busy from the start of its fill until the pipeline has read it for the
  // last time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q <= '0;
      set_ready  <= '0;
    end else begin
      if (round_start) begin
        set_busy_q <= '0;
        set_ready  <= '0;
      end else begin
        if (can_start) begin
          set_busy_q[next_set] <= 1'b1;
        end
        if (exp_valid && out_last) begin
          set_ready[out_set] <= 1'b1;
        end
        if (take_valid) begin
          set_ready[take_set] <= 1'b0;
        end
        if (release_valid) begin
          set_busy_q[release_set] <= 1'b0;
        end
      end
    end
  end

endmodule
