// Window row pipeline and normal equations

module pxt_fit_rows
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 round_start,
    input  logic                                                 width,
    input  logic              [    IonCntW-1:0]                  ion_count,
    // Sets from the column factor unit
    input  logic              [    NumSets-1:0]                  set_ready,
    input  logic              [    NumSets-1:0][    IonIdxW-1:0] set_ion,
    input  logic              [    NumSets-1:0][  TmplSizeW-1:0] set_size,
    input  logic              [    NumSets-1:0][           11:0] set_row0,
    input  logic              [    NumSets-1:0][    NbrCntW-1:0] set_count,
    input  logic              [    NumSets-1:0][   PassCntW-1:0] set_passes,
    input  pxt_fit_param_t    [    NumSets-1:0]                  set_own,
    input  pxt_fit_width_t    [    NumSets-1:0]                  set_own_width,
    input  pxt_fit_factor_t   [    NumSets-1:0][MaxTmplSize-1:0] set_own_fx,
    input  pxt_fit_agx_t      [    NumSets-1:0][MaxTmplSize-1:0] set_own_agx,
    output logic                                                 take_valid,
    output logic              [       SetW-1:0]                  take_set,
    output logic                                                 release_valid,
    output logic              [       SetW-1:0]                  release_set,
    // Neighbour store
    output logic                                                 par_rd_en,
    output logic              [ StoreAddrW-1:0]                  par_rd_addr,
    input  pxt_fit_lane_par_t [      Lanes-1:0]                  par_rd_data,
    output logic                                                 col_rd_en,
    output logic              [ StoreAddrW-1:0]                  col_rd_addr,
    input  pxt_fit_agx_t      [MaxTmplSize-1:0][      Lanes-1:0] col_rd_data,
    // Window rows of the frame being fitted
    output logic                                                 win_rd_en,
    output logic              [   WinAddrW-1:0]                  win_rd_addr,
    input  logic              [   RowWordW-1:0]                  win_rd_data,
    // One system per ion
    output logic                                                 sys_valid,
    output pxt_fit_sys_t                                         sys,
    output pxt_fit_own_t                                         sys_own
);

  localparam int unsigned Stages = 12;
  localparam int unsigned Front = 11;
  localparam int unsigned SumW = 23;
  localparam int unsigned ProdW = 28;
  // A lane sum holds eight models and the neighbour sum 63, and the
  // difference also the pixel, the own model and the background, so none of
  // them can wrap
  localparam int unsigned HalfW = ValW + 2;
  localparam int unsigned LaneSumW = ValW + 3;
  localparam int unsigned NaccW = ValW + 6;
  localparam int unsigned DiffW = NaccW + 2;
  localparam logic signed [DiffW-1:0] ResidMax = DiffW'((1 << (ValW - 1)) - 1);
  localparam logic signed [DiffW-1:0] ResidMin = -DiffW'(1 << (ValW - 1));

  typedef struct packed {
    logic [SetW-1:0]     set;
    logic [PassW-1:0]    pass;
    logic [TmplRowW-1:0] row;
    logic                own;
    logic                first_row;
    logic                last_row;
    logic [Lanes-1:0]    lane_on;
  } slot_t;

  typedef struct packed {
    logic [SetW-1:0]  set;
    logic [PassW-1:0] pass;
    logic             own;
  } col_tag_t;

  typedef logic signed [ValW-1:0] val_t;
  typedef logic signed [HalfW-1:0] half_t;
  typedef logic signed [LaneSumW-1:0] lane_sum_t;
  typedef logic signed [NaccW-1:0] nacc_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [AccW-1:0] acc_t;

  // Issue state
  logic issuing_q;
  logic [IonCntW-1:0] issue_ion_q;
  logic [IonCntW-1:0] count_q;
  logic [SetW-1:0] cur_set_q;
  logic [PassCntW-1:0] pass_q;
  logic [TmplRowW-1:0] row_q;
  logic last_slot;
  logic next_ok;
  logic signed [NbrCntW+1:0] lanes_left;
  slot_t slot;

  // Pipeline state
  logic [Front-1:0] front_valid_q;
  slot_t front_q;
  logic signed [11:0] coord_q;
  col_tag_t col_tag;
  logic [Stages-1:0] valid_q;
  slot_t tag_q[Stages];
  logic y_valid;
  pxt_fit_factor_t gy;
  slot_t y_tag;
  logic [RowWordW-1:0] win_q3;
  half_t [1:0][MaxTmplSize-1:0] half_q;
  lane_sum_t [MaxTmplSize-1:0] lane_sum_q;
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

  // Lanes of a neighbour pass: lane l of pass p holds neighbour 8p + l
  assign lanes_left = (NbrCntW + 2)'(set_count[cur_set_q]) - (NbrCntW + 2)'({pass_q, LaneW'(0)});

  always_comb begin
    slot.set       = cur_set_q;
    slot.pass      = PassW'(pass_q);
    slot.row       = row_q;
    slot.own       = (pass_q == set_passes[cur_set_q]);
    slot.first_row = (row_q == '0);
    slot.last_row  = (row_q == set_size[cur_set_q] - 1'b1);
    for (int l = 0; l < Lanes; l++) begin
      slot.lane_on[l] = slot.own ? (l == 0) : (lanes_left > (NbrCntW + 2)'(l));
    end
  end

  assign last_slot  = issuing_q && slot.own && slot.last_row;
  assign next_ok    = (issue_ion_q < count_q) && set_ready[SetW'(issue_ion_q)];

  assign take_valid = !round_start && (!issuing_q || last_slot) && next_ok;
  assign take_set   = SetW'(issue_ion_q);

  // Issue the slots: each window row, its neighbour passes first and the own
  // model last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q   <= 1'b0;
      issue_ion_q <= '0;
      count_q     <= '0;
      cur_set_q   <= '0;
      pass_q      <= '0;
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
        pass_q      <= '0;
        row_q       <= '0;
      end else if (last_slot) begin
        issuing_q <= 1'b0;
      end else if (issuing_q) begin
        if (slot.own) begin
          pass_q <= '0;
          row_q  <= row_q + 1'b1;
        end else begin
          pass_q <= pass_q + 1'b1;
        end
      end
    end
  end

  // Read the neighbours' row positions, then start the lanes
  assign par_rd_en   = issuing_q && !slot.own;
  assign par_rd_addr = {cur_set_q, PassW'(pass_q)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= '0;
    end else begin
      front_valid_q <= {front_valid_q[Front-2:0], issuing_q};
    end
  end

  always_ff @(posedge clk) begin
    if (issuing_q) begin
      front_q <= slot;
      coord_q <= set_row0[cur_set_q] + 12'(row_q);
    end
  end

  // Read the column factors of the pass as its row factors leave the table
  pxt_fit_delay #(
      .Width($bits(col_tag_t)),
      .Depth(Front - 1)
  ) u_col_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(front_valid_q[0]),
      .in_data ({front_q.set, front_q.pass, front_q.own}),
      .out_data(col_tag)
  );

  assign col_rd_en   = front_valid_q[Front-1] && !col_tag.own;
  assign col_rd_addr = {col_tag.set, col_tag.pass};

  // Neighbour lanes beside the own model, which takes lane 0
  logic signed [Lanes-1:0][FitPosW-1:0] lane_pos;
  logic [Lanes-1:0][InvSigW-1:0] lane_inv;
  logic [RatioW-1:0] own_ratio;
  pxt_fit_agx_t [Lanes-1:0][MaxTmplSize-1:0] lane_agx;
  val_t [Lanes-1:0][MaxTmplSize-1:0] lane_model;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (front_q.own) begin
        lane_pos[l] = (l == 0) ? set_own[front_q.set].y : '0;
        lane_inv[l] = (l == 0) ? set_own_width[front_q.set].y.inv : '0;
      end else begin
        lane_pos[l] = FitPosW'(par_rd_data[l].y);
        lane_inv[l] = par_rd_data[l].inv_y;
      end
      for (int c = 0; c < MaxTmplSize; c++) begin
        if (y_tag.own) begin
          lane_agx[l][c] = (l == 0) ? set_own_agx[y_tag.set][c] : '0;
        end else begin
          lane_agx[l][c] = col_rd_data[c][l];
        end
      end
    end
  end

  assign own_ratio = front_q.own ? set_own_width[front_q.set].y.ratio : '0;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    if (l == 0) begin : g_own
      pxt_fit_lane #(
          .TagW($bits(slot_t)),
          .Full(1'b1)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (front_valid_q[0]),
          .in_coord    (coord_q),
          .in_pos      (lane_pos[l]),
          .in_inv_sigma(lane_inv[l]),
          .width       (width),
          .in_ratio    (own_ratio),
          .in_tag      (front_q),
          .row_valid   (y_valid),
          .row_factor  (gy),
          .row_tag     (y_tag),
          .col_agx     (lane_agx[l]),
          .model       (lane_model[l])
      );
    end else begin : g_nbr
      // Lane 0 gives the valid and tag of every lane
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_valid;
      logic unused_tag;
      pxt_fit_factor_t row_factor;
      /* verilator lint_on UNUSEDSIGNAL */

      pxt_fit_lane #(
          .TagW(1),
          .Full(1'b0)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (front_valid_q[0]),
          .in_coord    (coord_q),
          .in_pos      (lane_pos[l]),
          .in_inv_sigma(lane_inv[l]),
          .width       (width),
          .in_ratio    ('0),
          .in_tag      (1'b0),
          .row_valid   (unused_valid),
          .row_factor  (row_factor),
          .row_tag     (unused_tag),
          .col_agx     (lane_agx[l]),
          .model       (lane_model[l])
      );
    end
  end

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

  // Window row of the own slot, read two stages ahead of the residual
  assign win_rd_en = valid_q[1] && tag_q[1].own;
  assign win_rd_addr = WinAddrW'(set_ion[tag_q[1].set]) * WinAddrW'(MaxTmplSize) +
      WinAddrW'(tag_q[1].row);

  always_ff @(posedge clk) begin
    if (valid_q[2] && tag_q[2].own) begin
      win_q3 <= win_rd_data;
    end
  end

  // Add up the lanes of the slot in two steps, lanes past the count left out
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int c = 0; c < MaxTmplSize; c++) begin
        for (int h = 0; h < 2; h++) begin
          half_t sum;
          sum = '0;
          for (int l = h * Lanes / 2; l < (h + 1) * Lanes / 2; l++) begin
            if (tag_q[1].lane_on[l]) begin
              sum = sum + HalfW'(lane_model[l][c]);
            end
          end
          half_q[h][c] <= sum;
        end
      end
    end
    if (valid_q[2]) begin
      for (int c = 0; c < MaxTmplSize; c++) begin
        lane_sum_q[c] <= LaneSumW'(half_q[0][c]) + LaneSumW'(half_q[1][c]);
      end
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
          nacc_q[c] <= nacc_q[c] + NaccW'(lane_sum_q[c]);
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
        diff = (DiffW'(pix) <<< 4) - DiffW'(nacc_q[c]) - DiffW'(lane_sum_q[c]) -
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

  // A width round sends the squared widths in place of the positions, and
  // a = A, with the shifts of the two width columns
  always_ff @(posedge clk) begin
    if (valid_q[10] && tag_q[10].own && tag_q[10].last_row) begin
      pxt_fit_width_t own_width;
      own_width = set_own_width[tag_q[10].set];
      sys_own.ion   <= set_ion[tag_q[10].set];
      sys_own.param <= set_own[tag_q[10].set];
      if (width) begin
        sys_own.param.x   <= FitPosW'(own_width.x.square);
        sys_own.param.y   <= FitPosW'(own_width.y.square);
        sys_own.inv_sigma <= InvOne;
        sys_own.shift_x   <= own_width.x.shift;
        sys_own.shift_y   <= own_width.y.shift;
      end else begin
        sys_own.inv_sigma <= own_width.y.inv;
        sys_own.shift_x   <= '0;
        sys_own.shift_y   <= '0;
      end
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
