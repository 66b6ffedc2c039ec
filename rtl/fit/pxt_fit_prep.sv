// Column factors and parameters of the ions ahead

module pxt_fit_prep
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic round_start,
    input logic width,
    input logic [IonCntW-1:0] ion_count,
    // Ions of the round, taken in index order
    input logic [MaxIons-1:0] take_mask,
    input logic [IonCntW-1:0] take_count,
    input logic [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size,
    input logic [MaxSpecies-1:0][PsfWidthW-1:0] psf_width,
    input logic [MaxIons-1:0][XW-1:0] cx,
    input logic [MaxIons-1:0][YW-1:0] cy,
    input logic [MaxIons-1:0][SpeciesW-1:0] species,
    // Parameter table read, one cycle
    output logic param_rd_en,
    output logic [IonIdxW-1:0] param_rd_ion,
    input pxt_fit_param_t param_rd_data,
    input pxt_fit_width_t width_rd_data,
    // Whether each ion has neighbours
    output logic nbr_valid,
    output logic [IonIdxW-1:0] nbr_ion,
    output logic nbr_any,
    // Sets to the row pipeline
    input logic take_valid,
    input logic [SetW-1:0] take_set,
    input logic release_valid,
    input logic [SetW-1:0] release_set,
    output logic [NumSets-1:0] set_ready,
    output logic [NumSets-1:0][IonIdxW-1:0] set_ion,
    output logic [NumSets-1:0][TmplSizeW-1:0] set_size,
    output logic [NumSets-1:0][11:0] set_row0,
    output logic [NumSets-1:0][NbrCntW-1:0] set_count,
    output logic [NumSets-1:0][PassCntW-1:0] set_passes,
    output pxt_fit_param_t [NumSets-1:0] set_own,
    output pxt_fit_width_t [NumSets-1:0] set_own_width,
    output pxt_fit_factor_t [NumSets-1:0][MaxTmplSize-1:0] set_own_fx,
    output pxt_fit_agx_t [NumSets-1:0][MaxTmplSize-1:0] set_own_agx,
    // Neighbour store, read a pass of lanes at a time
    input logic par_rd_en,
    input logic [StoreAddrW-1:0] par_rd_addr,
    output pxt_fit_lane_par_t [Lanes-1:0] par_rd_data,
    input logic col_rd_en,
    input logic [StoreAddrW-1:0] col_rd_addr,
    output pxt_fit_agx_t [MaxTmplSize-1:0][Lanes-1:0] col_rd_data
);

  localparam int unsigned ColW = TmplRowW;
  localparam int unsigned AmpBankW = 2;
  localparam int unsigned AmpBanks = 4;

  typedef struct packed {
    logic signed [FitPosW-1:0] x;
    logic [StoreYW-1:0]        y;
    logic [AmpW-1:0]           amp;
    logic [InvSigW-1:0]        inv_x;
    logic [InvSigW-1:0]        inv_y;
  } stage_t;

  typedef struct packed {
    logic [SetW-1:0]     set;
    logic [PassW-1:0]    pass;
    logic [ColW-1:0]     col;
    logic [AmpBankW-1:0] bank;
    logic                last;
  } lane_tag_t;

  typedef struct packed {
    logic [SetW-1:0] set;
    logic [ColW-1:0] col;
    logic            last;
  } col_tag_t;

  // Round and mask requests
  logic running_q;
  logic [IonCntW-1:0] count_q;
  logic [MaxIons-1:0] req_left_q;
  logic [IonIdxW-1:0] req_ion;
  logic [IonCntW-1:0] take_seq_q;
  logic req_busy_q;
  logic req_valid;
  logic mask_valid;
  logic [IonIdxW-1:0] mask_ion;
  logic [MaxIons-1:0] mask;
  logic [NbrCntW-1:0] mask_count;
  logic held_valid_q;
  logic [IonIdxW-1:0] held_ion_q;
  logic [MaxIons-1:0] held_mask_q;
  logic [NbrCntW-1:0] held_count_q;

  // Reader
  logic take_ion;
  logic [SetW-1:0] held_set;
  logic [SpeciesW-1:0] held_species;
  logic [TmplSizeW-1:0] held_size;
  logic rd_active_q;
  logic [SetW-1:0] cur_set_q;
  logic [MaxIons-1:0] remain_q;
  logic [MaxIons-1:0] remain_next;
  logic [IonIdxW-1:0] first_nbr;
  logic [LaneW-1:0] fill_q;
  logic [PassW-1:0] fill_pass_q;
  logic group_issued_q;
  logic nbr_rd;
  logic group_end;

  // Read results, one cycle later
  logic rd_own_q;
  logic rd_nbr_q;
  logic [LaneW-1:0] rd_slot_q;
  logic rd_group_end_q;
  logic rd_last_q;
  logic [SetW-1:0] rd_set_q;
  logic [PassW-1:0] rd_pass_q;

  // Staged group and lanes
  stage_t [Lanes-1:0] stage_q;
  logic stage_full_q;
  logic [SetW-1:0] stage_set_q;
  logic [PassW-1:0] stage_pass_q;
  logic [LaneW:0] stage_count_q;
  logic stage_last_q;
  logic launch;
  logic lanes_busy_q;
  logic [ColW-1:0] lane_col_q;
  logic [SetW-1:0] lane_set_q;
  logic [PassW-1:0] lane_pass_q;
  logic lane_last_q;
  logic [AmpBankW-1:0] lane_bank_q;
  logic [AmpBankW-1:0] next_bank;
  logic signed [Lanes-1:0][FitPosW-1:0] lane_x_q;
  logic [Lanes-1:0][InvSigW-1:0] lane_inv_q;
  logic [AmpBanks-1:0][Lanes-1:0][AmpW-1:0] lane_amp_q;
  logic [NumSets-1:0][11:0] set_col0_q;

  // Own model
  logic own_busy_q;
  logic [ColW-1:0] own_col_q;
  logic [SetW-1:0] own_set_q;
  logic [TmplSizeW-1:0] own_size_q;
  logic signed [FitPosW-1:0] own_x_q;
  logic [InvSigW-1:0] own_inv_q;
  logic [RatioW-1:0] own_ratio_q;
  logic own_free;

  // Set state
  logic [NumSets-1:0] set_busy_q;
  logic [NumSets-1:0] set_taken_q;
  logic [NumSets-1:0] own_pend_q;
  logic [NumSets-1:0] lane_pend_q;
  logic own_done;
  logic [SetW-1:0] own_done_set;
  logic lane_done;
  logic [SetW-1:0] lane_done_set;

  // Neighbour masks, one ion ahead of the reader
  always_comb begin
    req_ion = '0;
    for (int j = MaxIons - 1; j >= 0; j--) begin
      if (req_left_q[j]) req_ion = IonIdxW'(j);
    end
  end

  assign req_valid = running_q && (!req_busy_q || take_ion) && (req_left_q != '0);

  pxt_fit_nbr u_nbr (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (round_start),
      .ion_count (ion_count),
      .tmpl_size (tmpl_size),
      .psf_width (psf_width),
      .cx        (cx),
      .cy        (cy),
      .species   (species),
      .req_valid (req_valid),
      .req_ion   (req_ion),
      .mask_valid(mask_valid),
      .mask_ion  (mask_ion),
      .mask      (mask),
      .mask_count(mask_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      count_q      <= '0;
      req_left_q   <= '0;
      take_seq_q   <= '0;
      req_busy_q   <= 1'b0;
      held_valid_q <= 1'b0;
    end else if (round_start) begin
      running_q    <= take_count != '0;
      count_q      <= take_count;
      req_left_q   <= take_mask;
      take_seq_q   <= '0;
      req_busy_q   <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      if (take_ion) begin
        req_busy_q   <= 1'b0;
        held_valid_q <= 1'b0;
        take_seq_q   <= take_seq_q + 1'b1;
      end
      if (req_valid) begin
        req_busy_q <= 1'b1;
        req_left_q[req_ion] <= 1'b0;
      end
      if (mask_valid) begin
        held_valid_q <= 1'b1;
      end
      if (take_ion && take_seq_q + 1'b1 == count_q) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mask_valid) begin
      held_ion_q   <= mask_ion;
      held_mask_q  <= mask;
      held_count_q <= mask_count;
    end
  end

  // Take the next ion once its set is free and the own model unit has room:
  // read its own parameters, then its neighbours' in index order. Sets go by
  // the order of the round's ions, which the row pipeline follows.
  assign held_set = SetW'(take_seq_q);
  assign held_species = species[held_ion_q];
  assign held_size = tmpl_size[held_species];
  assign own_free = !own_busy_q || (32'(own_col_q) + 2 >= 32'(own_size_q));
  assign take_ion = held_valid_q && !set_busy_q[held_set] && !rd_active_q && !rd_own_q && own_free;

  // Lowest neighbour left to read
  always_comb begin
    first_nbr = '0;
    for (int j = MaxIons - 1; j >= 0; j--) begin
      if (remain_q[j]) first_nbr = IonIdxW'(j);
    end
  end

  assign remain_next = remain_q & ~(MaxIons'(1) << first_nbr);
  assign nbr_rd = rd_active_q && (!group_issued_q || launch);
  assign group_end = (fill_q == LaneW'(Lanes - 1)) || (remain_next == '0);

  assign param_rd_en = take_ion || nbr_rd;
  assign param_rd_ion = take_ion ? held_ion_q : first_nbr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q    <= 1'b0;
      fill_q         <= '0;
      fill_pass_q    <= '0;
      group_issued_q <= 1'b0;
    end else if (round_start) begin
      rd_active_q    <= 1'b0;
      fill_q         <= '0;
      fill_pass_q    <= '0;
      group_issued_q <= 1'b0;
    end else begin
      if (launch) begin
        group_issued_q <= 1'b0;
      end
      if (take_ion) begin
        rd_active_q <= (held_count_q != '0);
        fill_q      <= '0;
        fill_pass_q <= '0;
      end else if (nbr_rd) begin
        if (remain_next == '0) begin
          rd_active_q <= 1'b0;
        end
        if (group_end) begin
          fill_q         <= '0;
          fill_pass_q    <= fill_pass_q + 1'b1;
          group_issued_q <= 1'b1;
        end else begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_ion) begin
      cur_set_q <= held_set;
      remain_q  <= held_mask_q;
    end else if (nbr_rd) begin
      remain_q <= remain_next;
    end
  end

  // Tag each read for its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_own_q <= 1'b0;
      rd_nbr_q <= 1'b0;
    end else begin
      rd_own_q <= take_ion;
      rd_nbr_q <= nbr_rd && !take_ion;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ion) begin
      rd_set_q <= held_set;
    end else if (nbr_rd) begin
      rd_slot_q      <= fill_q;
      rd_group_end_q <= group_end;
      rd_last_q      <= remain_next == '0;
      rd_set_q       <= cur_set_q;
      rd_pass_q      <= fill_pass_q;
    end
  end

  // Set descriptors and whether the ion is damped
  always_ff @(posedge clk) begin
    if (take_ion) begin
      set_ion[held_set] <= held_ion_q;
      set_size[held_set] <= held_size;
      set_count[held_set] <= held_count_q;
      set_passes[held_set] <= PassCntW'(((NbrCntW + 1)'(held_count_q) + (NbrCntW + 1)'(Lanes - 1)) >> LaneW);
      set_row0[held_set] <= $signed({5'b0, cy[held_ion_q]}) - $signed(12'(held_size >> 1));
      set_col0_q[held_set] <= $signed({3'b0, cx[held_ion_q]}) - $signed(12'(held_size >> 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nbr_valid <= 1'b0;
    end else begin
      nbr_valid <= take_ion;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ion) begin
      nbr_ion <= held_ion_q;
      nbr_any <= held_count_q != '0;
    end
  end

  // Stage the neighbours of one pass
  always_ff @(posedge clk) begin
    if (rd_nbr_q) begin
      stage_q[rd_slot_q].x     <= param_rd_data.x;
      stage_q[rd_slot_q].y     <= StoreYW'(param_rd_data.y);
      stage_q[rd_slot_q].amp   <= param_rd_data.amp;
      stage_q[rd_slot_q].inv_x <= width_rd_data.x.inv;
      stage_q[rd_slot_q].inv_y <= width_rd_data.y.inv;
      if (rd_group_end_q) begin
        stage_set_q   <= rd_set_q;
        stage_pass_q  <= rd_pass_q;
        stage_count_q <= (LaneW + 1)'(rd_slot_q) + 1'b1;
        stage_last_q  <= rd_last_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_full_q <= 1'b0;
    end else if (round_start) begin
      stage_full_q <= 1'b0;
    end else if (rd_nbr_q && rd_group_end_q) begin
      stage_full_q <= 1'b1;
    end else if (launch) begin
      stage_full_q <= 1'b0;
    end
  end

  // Launch a pass when the lanes finish the one before. Every lane walks the
  // nine window columns, one a cycle; lanes past the neighbour count carry
  // zeros, so that every word of the store is written whole.
  assign launch = stage_full_q && (!lanes_busy_q || lane_col_q == ColW'(MaxTmplSize - 1));
  assign next_bank = lane_bank_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_busy_q <= 1'b0;
      lane_col_q   <= '0;
      lane_bank_q  <= '0;
    end else if (round_start) begin
      lanes_busy_q <= 1'b0;
      lane_col_q   <= '0;
    end else if (launch) begin
      lanes_busy_q <= 1'b1;
      lane_col_q   <= '0;
      lane_bank_q  <= next_bank;
    end else if (lanes_busy_q) begin
      if (lane_col_q == ColW'(MaxTmplSize - 1)) begin
        lanes_busy_q <= 1'b0;
      end else begin
        lane_col_q <= lane_col_q + 1'b1;
      end
    end
  end

  // The amplitude waits in one of four banks for the factors of its pass,
  // which leave the table unit after the next pass has started
  always_ff @(posedge clk) begin
    if (launch) begin
      lane_set_q  <= stage_set_q;
      lane_pass_q <= stage_pass_q;
      lane_last_q <= stage_last_q;
      for (int l = 0; l < Lanes; l++) begin
        if ((LaneW + 1)'(l) < stage_count_q) begin
          lane_x_q[l] <= stage_q[l].x;
          lane_inv_q[l] <= stage_q[l].inv_x;
          lane_amp_q[next_bank][l] <= stage_q[l].amp;
        end else begin
          lane_x_q[l] <= '0;
          lane_inv_q[l] <= '0;
          lane_amp_q[next_bank][l] <= '0;
        end
      end
    end
  end

  // Row positions and inverse widths of the pass, for the row pipeline
  pxt_fit_lane_par_t [Lanes-1:0] par_wr_data;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if ((LaneW + 1)'(l) < stage_count_q) begin
        par_wr_data[l].y     = stage_q[l].y;
        par_wr_data[l].inv_y = stage_q[l].inv_y;
      end else begin
        par_wr_data[l] = '0;
      end
    end
  end

  pxt_ram_1r1w #(
      .Depth     (StoreDepth),
      .Width     (Lanes * $bits(pxt_fit_lane_par_t)),
      .MacroDepth(32),
      .MacroWidth(46)
  ) u_par (
      .clk    (clk),
      .wr_en  (launch),
      .wr_addr({stage_set_q, stage_pass_q}),
      .wr_data(par_wr_data),
      .rd_en  (par_rd_en),
      .rd_addr(par_rd_addr),
      .rd_data(par_rd_data)
  );

  // Column factors of the neighbours, times their amplitudes
  logic lane_out_valid;
  pxt_fit_factor_t [Lanes-1:0] lane_factor;
  lane_tag_t lane_out_tag;
  col_tag_t lane_agx_tag;
  logic [PassW-1:0] lane_agx_pass;
  // The sign bit of a product of two positive operands is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0][AgxW:0] lane_agx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lane_delay_valid_q;
  logic lane_agx_valid_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    if (l == 0) begin : g_tagged
      pxt_fit_exp #(
          .TagW($bits(lane_tag_t)),
          .Full(1'b0)
      ) u_exp (
          .clk         (clk),
          .rst_n       (rst_n),
          .width       (width),
          .in_valid    (lanes_busy_q),
          .in_coord    (set_col0_q[lane_set_q] + 12'(lane_col_q)),
          .in_pos      (lane_x_q[l]),
          .in_inv_sigma(lane_inv_q[l]),
          .in_ratio    ('0),
          .in_tag      ({lane_set_q, lane_pass_q, lane_col_q, lane_bank_q, lane_last_q}),
          .out_valid   (lane_out_valid),
          .out_factor  (lane_factor[l]),
          .out_tag     (lane_out_tag)
      );
    end else begin : g_plain
      // The tag and valid of lane 0 serve every lane
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_valid;
      logic unused_tag;
      /* verilator lint_on UNUSEDSIGNAL */

      pxt_fit_exp #(
          .TagW(1),
          .Full(1'b0)
      ) u_exp (
          .clk         (clk),
          .rst_n       (rst_n),
          .width       (width),
          .in_valid    (lanes_busy_q),
          .in_coord    (set_col0_q[lane_set_q] + 12'(lane_col_q)),
          .in_pos      (lane_x_q[l]),
          .in_inv_sigma(lane_inv_q[l]),
          .in_ratio    ('0),
          .in_tag      (1'b0),
          .out_valid   (unused_valid),
          .out_factor  (lane_factor[l]),
          .out_tag     (unused_tag)
      );
    end

    pxt_fit_mul #(
        .AW   (AmpW + 1),
        .BW   (GW + 1),
        .Shift(GFrac + 6 - AgxFrac),
        .OutW (AgxW + 1)
    ) u_amp (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(lane_out_valid),
        .a       ({1'b0, lane_amp_q[lane_out_tag.bank][l]}),
        .b       ({1'b0, lane_factor[l].g}),
        .p       (lane_agx[l])
    );
  end

  pxt_fit_delay #(
      .Width($bits(col_tag_t) + PassW),
      .Depth(2)
  ) u_lane_tag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(lane_out_valid),
      .in_data ({lane_out_tag.set, lane_out_tag.col, lane_out_tag.last, lane_out_tag.pass}),
      .out_data({lane_agx_tag, lane_agx_pass})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_delay_valid_q <= 1'b0;
      lane_agx_valid_q   <= 1'b0;
    end else begin
      lane_delay_valid_q <= lane_out_valid;
      lane_agx_valid_q   <= lane_delay_valid_q;
    end
  end

  // One column RAM a window column, written once a pass
  pxt_fit_agx_t [Lanes-1:0] col_wr_data;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      col_wr_data[l] = AgxW'(lane_agx[l]);
    end
  end

  for (genvar c = 0; c < MaxTmplSize; c++) begin : g_col
    pxt_ram_1r1w #(
        .Depth     (StoreDepth),
        .Width     (Lanes * AgxW),
        .MacroDepth(32),
        .MacroWidth(46)
    ) u_col (
        .clk    (clk),
        .wr_en  (lane_agx_valid_q && lane_agx_tag.col == ColW'(c)),
        .wr_addr({lane_agx_tag.set, lane_agx_pass}),
        .wr_data(col_wr_data),
        .rd_en  (col_rd_en),
        .rd_addr(col_rd_addr),
        .rd_data(col_rd_data[c])
    );
  end

  assign lane_done = lane_agx_valid_q && lane_agx_tag.last &&
      (lane_agx_tag.col == ColW'(MaxTmplSize - 1));
  assign lane_done_set = lane_agx_tag.set;

  // Own model: every factor of each window column, one column a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_busy_q <= 1'b0;
      own_col_q  <= '0;
    end else if (round_start) begin
      own_busy_q <= 1'b0;
      own_col_q  <= '0;
    end else if (rd_own_q) begin
      own_busy_q <= 1'b1;
      own_col_q  <= '0;
    end else if (own_busy_q) begin
      if (32'(own_col_q) + 1 == 32'(own_size_q)) begin
        own_busy_q <= 1'b0;
      end else begin
        own_col_q <= own_col_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_own_q) begin
      own_set_q  <= rd_set_q;
      own_size_q <= set_size[rd_set_q];
      own_x_q    <= param_rd_data.x;
      own_inv_q  <= width_rd_data.x.inv;
      own_ratio_q <= width_rd_data.x.ratio;
      set_own[rd_set_q] <= param_rd_data;
      set_own_width[rd_set_q] <= width_rd_data;
    end
  end

  logic own_out_valid;
  pxt_fit_factor_t own_factor;
  col_tag_t own_out_tag;
  col_tag_t own_agx_tag;
  logic own_agx_valid_q;
  logic own_delay_valid_q;
  // Sign bit always clear, as for the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AgxW:0] own_agx;
  /* verilator lint_on UNUSEDSIGNAL */

  pxt_fit_exp #(
      .TagW($bits(col_tag_t)),
      .Full(1'b1)
  ) u_own_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .width       (width),
      .in_valid    (own_busy_q),
      .in_coord    (set_col0_q[own_set_q] + 12'(own_col_q)),
      .in_pos      (own_x_q),
      .in_inv_sigma(own_inv_q),
      .in_ratio    (own_ratio_q),
      .in_tag      ({own_set_q, own_col_q, 32'(own_col_q) + 1 == 32'(own_size_q)}),
      .out_valid   (own_out_valid),
      .out_factor  (own_factor),
      .out_tag     (own_out_tag)
  );

  pxt_fit_mul #(
      .AW   (AmpW + 1),
      .BW   (GW + 1),
      .Shift(GFrac + 6 - AgxFrac),
      .OutW (AgxW + 1)
  ) u_own_amp (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(own_out_valid),
      .a       ({1'b0, set_own[own_out_tag.set].amp}),
      .b       ({1'b0, own_factor.g}),
      .p       (own_agx)
  );

  pxt_fit_delay #(
      .Width($bits(col_tag_t)),
      .Depth(2)
  ) u_own_tag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(own_out_valid),
      .in_data (own_out_tag),
      .out_data(own_agx_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_delay_valid_q <= 1'b0;
      own_agx_valid_q   <= 1'b0;
    end else begin
      own_delay_valid_q <= own_out_valid;
      own_agx_valid_q   <= own_delay_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (own_out_valid) begin
      set_own_fx[own_out_tag.set][own_out_tag.col] <= own_factor;
    end
    if (own_agx_valid_q) begin
      set_own_agx[own_agx_tag.set][own_agx_tag.col] <= AgxW'(own_agx);
    end
  end

  assign own_done = own_agx_valid_q && own_agx_tag.last;
  assign own_done_set = own_agx_tag.set;

  // Set state: busy from the take of its ion until the row pipeline has read
  // it for the last time, ready once its last factor is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q  <= '0;
      set_taken_q <= '0;
      own_pend_q  <= '0;
      lane_pend_q <= '0;
    end else if (round_start) begin
      set_busy_q  <= '0;
      set_taken_q <= '0;
      own_pend_q  <= '0;
      lane_pend_q <= '0;
    end else begin
      if (own_done) begin
        own_pend_q[own_done_set] <= 1'b0;
      end
      if (lane_done) begin
        lane_pend_q[lane_done_set] <= 1'b0;
      end
      if (take_ion) begin
        set_busy_q[held_set]  <= 1'b1;
        set_taken_q[held_set] <= 1'b0;
        own_pend_q[held_set]  <= 1'b1;
        lane_pend_q[held_set] <= held_count_q != '0;
      end
      if (take_valid) begin
        set_taken_q[take_set] <= 1'b1;
      end
      if (release_valid) begin
        set_busy_q[release_set] <= 1'b0;
      end
    end
  end

  assign set_ready = set_busy_q & ~set_taken_q & ~own_pend_q & ~lane_pend_q;

endmodule
