// Window row pipeline and normal equations

module pxt_fit_rows
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    input  logic                                                                     round_start,
    input  logic            [ IonCntW-1:0]                                           ion_count,
    // Sets from the column factor unit
    input  logic            [ NumSets-1:0]                                           set_ready,
    input  logic            [ NumSets-1:0][    IonIdxW-1:0]                          set_ion,
    input  logic            [ NumSets-1:0][     ModelW-1:0]                          set_nbrs,
    input  logic            [ NumSets-1:0][  TmplSizeW-1:0]                          set_size,
    input  logic            [ NumSets-1:0][           11:0]                          set_row0,
    input  logic            [ NumSets-1:0][  MaxModels-1:0][    FitPosW-1:0]         set_model_y,
    input  logic            [ NumSets-1:0][  MaxModels-1:0][       AmpW-1:0]         set_model_amp,
    input  logic            [ NumSets-1:0][  MaxModels-1:0][    InvSigW-1:0]         set_model_inv,
    input  pxt_fit_param_t  [ NumSets-1:0]                                           set_own,
    input  logic            [ NumSets-1:0][  MaxModels-1:0][MaxTmplSize-1:0][GW-1:0] set_gx,
    input  pxt_fit_factor_t [ NumSets-1:0][MaxTmplSize-1:0]                          set_own_fx,
    output logic                                                                     take_valid,
    output logic            [    SetW-1:0]                                           take_set,
    output logic                                                                     release_valid,
    output logic            [    SetW-1:0]                                           release_set,
    // Window rows of the frame being fitted
    output logic                                                                     win_rd_en,
    output logic            [WinAddrW-1:0]                                           win_rd_addr,
    input  logic            [RowWordW-1:0]                                           win_rd_data,
    // One system per ion
    output logic                                                                     sys_valid,
    output pxt_fit_sys_t                                                             sys,
    output pxt_fit_own_t                                                             sys_own
);

  localparam int unsigned Stages = 12;
  localparam int unsigned SumW = 23;
  localparam int unsigned ProdW = 28;
  localparam int unsigned AgW = 27;
  // The neighbour sum holds six saturated models, and the difference also the
  // pixel, the own model and the background, so neither can wrap.
  localparam int unsigned NaccW = ValW + 3;
  localparam int unsigned DiffW = NaccW + 2;
  localparam logic signed [DiffW-1:0] ResidMax = DiffW'((1 << (ValW - 1)) - 1);
  localparam logic signed [DiffW-1:0] ResidMin = -DiffW'(1 << (ValW - 1));

  typedef struct packed {
    logic [SetW-1:0]     set;
    logic [ModelW-1:0]   model;
    logic [TmplRowW-1:0] row;
    logic                own;
    logic                first_row;
    logic                last_row;
  } slot_t;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic signed [NaccW-1:0] nacc_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [AccW-1:0] acc_t;

  // Issue state
  logic issuing_q;
  logic [IonCntW-1:0] issue_ion_q;
  logic [IonCntW-1:0] count_q;
  logic [SetW-1:0] cur_set_q;
  logic [ModelW-1:0] model_q;
  logic [TmplRowW-1:0] row_q;
  logic last_slot;
  logic next_ok;
  slot_t slot;

  // Pipeline state
  logic [Stages-1:0] valid_q;
  slot_t tag_q[Stages];
  logic y_valid;
  pxt_fit_factor_t gy;
  slot_t y_tag;
  logic signed [AgW-1:0] ag;
  logic ag_valid;
  logic [MaxTmplSize-1:0][GW-1:0] gx_q1;
  logic [MaxTmplSize-1:0][GW-1:0] gx_q2;
  val_t [MaxTmplSize-1:0] model;
  logic [RowWordW-1:0] win_q3;
  nacc_t [MaxTmplSize-1:0] nacc_q;
  val_t [MaxTmplSize-1:0] resid_q;
  logic [MaxTmplSize-1:0] weight_q;
  pxt_fit_factor_t [MaxTmplSize-1:0] own_fx_q;
  prod_t [MaxTmplSize-1:0] prod_g;
  prod_t [MaxTmplSize-1:0] prod_gu;
  sum_t [4:0] colsum_q;
  logic [3:0] count_w_q;
  logic signed [ProdW-1:0] rsum_q;
  acc_t [2:0] part_g_q;
  acc_t [2:0] part_gu_q;
  logic signed [AccW-1:0] r0_q;
  logic signed [AccW-1:0] r1_q;
  sum_t [4:0] colsum_d;
  logic [3:0] count_w_d;
  logic signed [ProdW-1:0] rsum_d;
  pxt_fit_factor_t gy_d;
  logic [3:0] count_w_dd;
  logic signed [ProdW-1:0] rsum_dd;
  logic signed [AccW-1:0] row_term[14];
  logic signed [AccW-1:0] acc_q[14];

  assign slot.set       = cur_set_q;
  assign slot.model     = model_q;
  assign slot.row       = row_q;
  assign slot.own       = (model_q == set_nbrs[cur_set_q]);
  assign slot.first_row = (row_q == '0);
  assign slot.last_row  = (row_q == set_size[cur_set_q] - 1'b1);
  assign last_slot      = issuing_q && slot.own && slot.last_row;
  assign next_ok        = (issue_ion_q < count_q) && set_ready[SetW'(issue_ion_q)];

  assign take_valid     = !round_start && (!issuing_q || last_slot) && next_ok;
  assign take_set       = SetW'(issue_ion_q);

  // Issue the slots: each window row, neighbours first, own model last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q   <= 1'b0;
      issue_ion_q <= '0;
      count_q     <= '0;
      cur_set_q   <= '0;
      model_q     <= '0;
      row_q       <= '0;
    end else begin
      if (round_start) begin
        issuing_q   <= 1'b0;
        issue_ion_q <= '0;
        count_q     <= ion_count;
      end else if ((!issuing_q || last_slot) && next_ok) begin
        issuing_q   <= 1'b1;
        cur_set_q   <= SetW'(issue_ion_q);
        issue_ion_q <= issue_ion_q + 1'b1;
        model_q     <= '0;
        row_q       <= '0;
      end else if (last_slot) begin
        issuing_q <= 1'b0;
      end else if (issuing_q) begin
        if (slot.own) begin
          model_q <= '0;
          row_q   <= row_q + 1'b1;
        end else begin
          model_q <= model_q + 1'b1;
        end
      end
    end
  end

  // Row factors of each slot
  pxt_fit_exp #(
      .TagW($bits(slot_t))
  ) u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (issuing_q),
      .in_coord    (set_row0[cur_set_q] + 12'(row_q)),
      .in_pos      (set_model_y[cur_set_q][model_index(model_q)]),
      .in_inv_sigma(set_model_inv[cur_set_q][model_index(model_q)]),
      .in_tag      (slot),
      .out_valid   (y_valid),
      .out_factor  (gy),
      .out_tag     (y_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], y_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (y_valid) begin
      tag_q[0] <= y_tag;
    end
    for (int s = 1; s < Stages; s++) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // Amplitude times the row factor
  pxt_fit_mul #(
      .AW   (AmpW + 1),
      .BW   (GW + 1),
      .Shift(11),
      .OutW (AgW)
  ) u_ag (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(y_valid),
      .a       ({1'b0, set_model_amp[y_tag.set][model_index(y_tag.model)]}),
      .b       ({1'b0, gy.g}),
      .p       (ag)
  );

  assign ag_valid = valid_q[1];

  always_ff @(posedge clk) begin
    if (y_valid) begin
      gx_q1 <= set_gx[y_tag.set][model_index(y_tag.model)];
    end
    if (valid_q[0]) begin
      gx_q2 <= gx_q1;
    end
  end

  // Model row
  for (genvar c = 0; c < MaxTmplSize; c++) begin : g_model
    pxt_fit_mul #(
        .AW   (AgW),
        .BW   (GW + 1),
        .Shift(21),
        .OutW (ValW)
    ) u_model (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(ag_valid),
        .a       (ag),
        .b       ({1'b0, gx_q2[c]}),
        .p       (model[c])
    );
  end

  // Window row of the own slot, read two stages ahead of the residual
  assign win_rd_en = valid_q[1] && tag_q[1].own;
  assign win_rd_addr = WinAddrW'(set_ion[tag_q[1].set]) * WinAddrW'(MaxTmplSize) +
      WinAddrW'(tag_q[1].row);

  always_ff @(posedge clk) begin
    if (valid_q[2] && tag_q[2].own) begin
      win_q3 <= win_rd_data;
    end
  end

  // Sum the neighbours of the row, then take the residual at the own slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nacc_q <= '0;
    end else if (round_start) begin
      nacc_q <= '0;
    end else if (valid_q[3]) begin
      for (int c = 0; c < MaxTmplSize; c++) begin
        if (tag_q[3].own) begin
          nacc_q[c] <= '0;
        end else begin
          nacc_q[c] <= nacc_q[c] + NaccW'(model[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3] && tag_q[3].own) begin
      for (int c = 0; c < MaxTmplSize; c++) begin
        logic signed [DiffW-1:0] diff;
        logic signed [ PixW-1:0] pix;
        pix = win_q3[c*PixW+:PixW];
        diff = (DiffW'(pix) <<< 4) - DiffW'(nacc_q[c]) - DiffW'(model[c]) -
            (DiffW'(set_own[tag_q[3].set].bg) <<< 2);
        if (diff > ResidMax) begin
          resid_q[c] <= ValW'(ResidMax);
        end else if (diff < ResidMin) begin
          resid_q[c] <= ValW'(ResidMin);
        end else begin
          resid_q[c] <= ValW'(diff);
        end
      end
      weight_q <= win_q3[MaxTmplSize*PixW+:MaxTmplSize];
      own_fx_q <= set_own_fx[tag_q[3].set];
    end
  end

  // Column sums over the valid pixels, and residual products
  always_ff @(posedge clk) begin
    if (valid_q[4] && tag_q[4].own) begin
      logic signed [SumW-1:0] s0, s1, s2, s3, s4;
      logic [3:0] nw;
      logic signed [ProdW-1:0] rs;
      s0 = '0;
      s1 = '0;
      s2 = '0;
      s3 = '0;
      s4 = '0;
      nw = '0;
      rs = '0;
      for (int c = 0; c < MaxTmplSize; c++) begin
        if (weight_q[c]) begin
          s0 = s0 + SumW'({1'b0, own_fx_q[c].g});
          s1 = s1 + SumW'(own_fx_q[c].gu);
          s2 = s2 + SumW'(own_fx_q[c].g2);
          s3 = s3 + SumW'(own_fx_q[c].g2u);
          s4 = s4 + SumW'(own_fx_q[c].g2u2);
          nw = nw + 1'b1;
          rs = rs + ProdW'(resid_q[c]);
        end
      end
      colsum_q  <= {s4, s3, s2, s1, s0};
      count_w_q <= nw;
      rsum_q    <= rs;
    end
  end

  for (genvar c = 0; c < MaxTmplSize; c++) begin : g_resid
    logic signed [ValW-1:0] masked;
    logic signed [GW:0] g_masked;
    logic signed [GW:0] gu_masked;

    // Columns past the window size hold no factors, so weight them out here
    assign masked    = weight_q[c] ? resid_q[c] : '0;
    assign g_masked  = weight_q[c] ? {1'b0, own_fx_q[c].g} : '0;
    assign gu_masked = weight_q[c] ? own_fx_q[c].gu : '0;

    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (ValW),
        .Shift(14),
        .OutW (ProdW)
    ) u_prod_g (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[4] && tag_q[4].own),
        .a       (g_masked),
        .b       (masked),
        .p       (prod_g[c])
    );

    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (ValW),
        .Shift(14),
        .OutW (ProdW)
    ) u_prod_gu (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[4] && tag_q[4].own),
        .a       (gu_masked),
        .b       (masked),
        .p       (prod_gu[c])
    );
  end

  // Add up the residual products in two steps
  always_ff @(posedge clk) begin
    if (valid_q[6] && tag_q[6].own) begin
      for (int k = 0; k < 3; k++) begin
        part_g_q[k]  <= AccW'(prod_g[3*k]) + AccW'(prod_g[3*k+1]) + AccW'(prod_g[3*k+2]);
        part_gu_q[k] <= AccW'(prod_gu[3*k]) + AccW'(prod_gu[3*k+1]) + AccW'(prod_gu[3*k+2]);
      end
    end
    if (valid_q[7] && tag_q[7].own) begin
      r0_q <= part_g_q[0] + part_g_q[1] + part_g_q[2];
      r1_q <= part_gu_q[0] + part_gu_q[1] + part_gu_q[2];
    end
  end

  pxt_fit_delay #(
      .Width(5 * SumW + 4 + ProdW),
      .Depth(3)
  ) u_colsum_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[5]),
      .in_data ({colsum_q, count_w_q, rsum_q}),
      .out_data({colsum_d, count_w_d, rsum_d})
  );

  pxt_fit_delay #(
      .Width($bits(pxt_fit_factor_t)),
      .Depth(9)
  ) u_gy_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(y_valid),
      .in_data (gy),
      .out_data(gy_d)
  );

  pxt_fit_delay #(
      .Width(4 + ProdW),
      .Depth(2)
  ) u_rsum_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[8]),
      .in_data ({count_w_d, rsum_d}),
      .out_data({count_w_dd, rsum_dd})
  );

  // Row terms: shape sums times row factors, residual sums times g
  typedef struct packed {
    logic signed [GW:0] row;
    logic signed [SumW-1:0] col;
  } shape_pair_t;

  shape_pair_t shape_in[9];

  always_comb begin
    // hxx, hxy, hyy, hxa, hya, hxb, hyb, haa, hab
    shape_in[0] = '{row: gy_d.g2, col: colsum_d[4]};
    shape_in[1] = '{row: gy_d.g2u, col: colsum_d[3]};
    shape_in[2] = '{row: gy_d.g2u2, col: colsum_d[2]};
    shape_in[3] = '{row: gy_d.g2, col: colsum_d[3]};
    shape_in[4] = '{row: gy_d.g2u, col: colsum_d[2]};
    shape_in[5] = '{row: {1'b0, gy_d.g}, col: colsum_d[1]};
    shape_in[6] = '{row: gy_d.gu, col: colsum_d[0]};
    shape_in[7] = '{row: gy_d.g2, col: colsum_d[2]};
    shape_in[8] = '{row: {1'b0, gy_d.g}, col: colsum_d[0]};
  end

  for (genvar k = 0; k < 9; k++) begin : g_shape
    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (SumW),
        .Shift(10),
        .OutW (AccW)
    ) u_shape (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[8] && tag_q[8].own),
        .a       (shape_in[k].row),
        .b       (shape_in[k].col),
        .p       (row_term[k])
    );
  end

  // bx, by, ba
  pxt_fit_mul #(
      .AW   (GW + 1),
      .BW   (AccW),
      .Shift(GFrac),
      .OutW (AccW)
  ) u_bx (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[8] && tag_q[8].own),
      .a       ({1'b0, gy_d.g}),
      .b       (r1_q),
      .p       (row_term[10])
  );

  pxt_fit_mul #(
      .AW   (GW + 1),
      .BW   (AccW),
      .Shift(GFrac),
      .OutW (AccW)
  ) u_by (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[8] && tag_q[8].own),
      .a       (gy_d.gu),
      .b       (r0_q),
      .p       (row_term[11])
  );

  pxt_fit_mul #(
      .AW   (GW + 1),
      .BW   (AccW),
      .Shift(GFrac),
      .OutW (AccW)
  ) u_ba (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[8] && tag_q[8].own),
      .a       ({1'b0, gy_d.g}),
      .b       (r0_q),
      .p       (row_term[12])
  );

  // hbb counts the valid pixels, bb sums the residuals
  assign row_term[9]  = AccW'(count_w_dd) <<< ShapeFrac;
  assign row_term[13] = AccW'(rsum_dd) <<< (ResFrac - ValFrac);

  // Accumulate over the rows of the ion. The residual sums saturate at
  // their 32 bits, because a window full of saturated residuals under
  // neighbour models far above the pixel values would wrap them.
  localparam int unsigned FirstResSum = 10;

  function automatic acc_t add_sat(input acc_t a, input acc_t b);
    logic signed [AccW:0] sum;
    sum = (AccW + 1)'(a) + (AccW + 1)'(b);
    if (sum[AccW] != sum[AccW-1]) begin
      return sum[AccW] ? {1'b1, {(AccW - 1) {1'b0}}} : {1'b0, {(AccW - 1) {1'b1}}};
    end
    return sum[AccW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[10] && tag_q[10].own) begin
      for (int k = 0; k < 14; k++) begin
        if (tag_q[10].first_row) begin
          acc_q[k] <= row_term[k];
        end else if (k >= FirstResSum) begin
          acc_q[k] <= add_sat(acc_q[k], row_term[k]);
        end else begin
          acc_q[k] <= acc_q[k] + row_term[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_valid     <= 1'b0;
      release_valid <= 1'b0;
      release_set   <= '0;
    end else begin
      sys_valid     <= valid_q[10] && tag_q[10].own && tag_q[10].last_row;
      release_valid <= valid_q[10] && tag_q[10].own && tag_q[10].last_row;
      release_set   <= tag_q[10].set;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[10] && tag_q[10].own && tag_q[10].last_row) begin
      sys_own.ion       <= set_ion[tag_q[10].set];
      sys_own.param     <= set_own[tag_q[10].set];
      sys_own.inv_sigma <= set_model_inv[tag_q[10].set][model_index(set_nbrs[tag_q[10].set])];
    end
  end

  assign sys.hxx = acc_q[0];
  assign sys.hxy = acc_q[1];
  assign sys.hyy = acc_q[2];
  assign sys.hxa = acc_q[3];
  assign sys.hya = acc_q[4];
  assign sys.hxb = acc_q[5];
  assign sys.hyb = acc_q[6];
  assign sys.haa = acc_q[7];
  assign sys.hab = acc_q[8];
  assign sys.hbb = acc_q[9];
  assign sys.bx  = acc_q[10];
  assign sys.by  = acc_q[11];
  assign sys.ba  = acc_q[12];
  assign sys.bb  = acc_q[13];

endmodule
