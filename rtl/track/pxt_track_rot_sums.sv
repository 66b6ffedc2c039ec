// Exact sums and residual of the angle estimate

module pxt_track_rot_sums
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sums_clear,
    input  logic                                   sums_valid,
    input  logic signed         [      QFineW-1:0] sums_qx,
    input  logic signed         [      QFineW-1:0] sums_qy,
    input  logic signed         [   TrackPosW-1:0] sums_mx,
    input  logic signed         [   TrackPosW-1:0] sums_my,
    output pxt_track_rot_sums_t                    sums,
    output logic                                   sums_busy,
    input  logic                                   resid_start,
    input  logic                [     RotMagW-1:0] resid_mag,
    input  logic                [RotResidualW-1:0] resid_limit,
    output logic                                   resid_done,
    output logic                [     RotResW-1:0] resid_value,
    output logic                                   resid_ok
);

  // A fine value splits into a signed upper and an unsigned lower part of
  // 15 bits, a position into parts of 10 bits
  localparam int unsigned QLowW = 15;
  localparam int unsigned MLowW = 10;
  // The products are formed from slices of a fine value, a (signed) and b of
  // the upper part and c and d of the lower, each widened to a signed 9 bits
  localparam int unsigned SliceW = 9;
  localparam int unsigned BW = 7;
  localparam int unsigned DW = 8;
  localparam int unsigned CrossPieceW = SliceW + MLowW + 1;
  localparam int unsigned SquarePieceW = 2 * SliceW;
  localparam int unsigned CrossPartW = QLowW + MLowW + 1;
  localparam int unsigned CrossGroupW = CrossPartW + 1;
  localparam int unsigned CrossJoinW = CrossGroupW + MLowW + 1;
  localparam int unsigned TermW = QFineW + TrackPosW + 1;
  localparam int unsigned QPartW = 2 * QLowW + 1;
  localparam int unsigned QGroupW = QPartW + 1;
  localparam int unsigned QJoinW = QGroupW + QLowW + 2;
  localparam int unsigned QTermW = 2 * QFineW + 1;
  localparam int unsigned MPartW = 2 * MLowW + 1;
  localparam int unsigned MGroupW = MPartW + 1;
  localparam int unsigned MJoinW = MGroupW + MLowW + 2;
  localparam int unsigned MTermW = 2 * TrackPosW + 1;
  localparam int unsigned Stages = 7;

  // Each sum accumulates in two halves, the upper one a cycle later
  localparam int unsigned SumLowW = RotSumW / 2;
  localparam int unsigned SumHighW = RotSumW - SumLowW;
  localparam int unsigned Q2LowW = RotQ2W / 2;
  localparam int unsigned Q2HighW = RotQ2W - Q2LowW;
  localparam int unsigned M2LowW = RotM2W / 2;
  localparam int unsigned M2HighW = RotM2W - M2LowW;

  // Residual: Q2 + M2 * 2^16 - mag * 2^9 in a lower part of 33 bits and an
  // upper part that takes its carry, then >> 24
  localparam int unsigned M2Shift = 16;
  localparam int unsigned MagShift = 9;
  localparam int unsigned ResShift = 24;
  localparam int unsigned ResSplit = 33;
  localparam int unsigned ResPartW = ResSplit + 2;
  localparam int unsigned BoundW = RotResidualW + IonCntW;
  localparam int unsigned ResStages = 3;

  // Check the slices and halves of the products
  if (QFineW - QLowW - BW > SliceW || BW >= SliceW || QLowW - DW >= SliceW ||
      DW >= SliceW) begin : g_bad_slices
    $error("pxt_track_rot_sums: slices of %0d bits cannot hold a fine value of %0d bits",
           SliceW, QFineW);
  end
  if (QFineW > 2 * QLowW || TrackPosW > 2 * MLowW) begin : g_bad_halves
    $error("pxt_track_rot_sums: upper halves wider than the lower ones");
  end

  // Check the sums and the residual against the bound QMagW for MaxIons sites
  if (QMagW + TrackPosW + IonIdxW + 1 > RotSumW || 2 * QMagW + IonIdxW > RotQ2W ||
      2 * TrackPosW + IonIdxW > RotM2W ||
      QMagW + TrackPosW + IonIdxW > RotMagW) begin : g_bad_sums
    $error("pxt_track_rot_sums: the sums of %0d sites can overflow", MaxIons);
  end
  if (2 * QMagW + IonIdxW >= RotResW + ResShift ||
      2 * TrackPosW + IonIdxW + M2Shift >= RotResW + ResShift ||
      RotQ2W - ResSplit + 2 > ResPartW || RotM2W + M2Shift - ResSplit + 2 > ResPartW ||
      RotMagW + MagShift - ResSplit + 2 > ResPartW) begin : g_bad_residual
    $error("pxt_track_rot_sums: the residual can overflow %0d bits", RotResW);
  end

  // Slices of a fine value
  typedef struct packed {
    logic signed [SliceW-1:0] a;
    logic signed [SliceW-1:0] b;
    logic signed [SliceW-1:0] c;
    logic signed [SliceW-1:0] d;
  } q_slices_t;

  // Pieces of one cross product, by slice and position half
  typedef struct packed {
    logic signed [CrossPieceW-1:0] a_mh;
    logic signed [CrossPieceW-1:0] b_mh;
    logic signed [CrossPieceW-1:0] a_ml;
    logic signed [CrossPieceW-1:0] b_ml;
    logic signed [CrossPieceW-1:0] c_mh;
    logic signed [CrossPieceW-1:0] d_mh;
    logic signed [CrossPieceW-1:0] c_ml;
    logic signed [CrossPieceW-1:0] d_ml;
  } cross_pieces_t;

  // Pieces of one square, by the two slices
  typedef struct packed {
    logic signed [SquarePieceW-1:0] aa;
    logic signed [SquarePieceW-1:0] ab;
    logic signed [SquarePieceW-1:0] bb;
    logic signed [SquarePieceW-1:0] ac;
    logic signed [SquarePieceW-1:0] ad;
    logic signed [SquarePieceW-1:0] bc;
    logic signed [SquarePieceW-1:0] bd;
    logic signed [SquarePieceW-1:0] cc;
    logic signed [SquarePieceW-1:0] cd;
    logic signed [SquarePieceW-1:0] dd;
  } q_pieces_t;

  // Parts of one product, by the halves that form them
  typedef struct packed {
    logic signed [CrossPartW-1:0] hh;
    logic signed [CrossPartW-1:0] hl;
    logic signed [CrossPartW-1:0] lh;
    logic signed [CrossPartW-1:0] ll;
  } cross_t;

  typedef struct packed {
    logic signed [QPartW-1:0] hh;
    logic signed [QPartW-1:0] hl;
    logic signed [QPartW-1:0] ll;
  } q_square_t;

  typedef struct packed {
    logic signed [MPartW-1:0] hh;
    logic signed [MPartW-1:0] hl;
    logic signed [MPartW-1:0] ll;
  } m_square_t;

  // Sums of the parts of one site, by their weight
  typedef struct packed {
    logic signed [CrossGroupW-1:0] hh;
    logic signed [CrossGroupW-1:0] hl;
    logic signed [CrossGroupW-1:0] lh;
    logic signed [CrossGroupW-1:0] ll;
  } cross_group_t;

  typedef struct packed {
    logic signed [CrossJoinW-1:0] high;
    logic signed [CrossJoinW-1:0] low;
  } cross_join_t;

  logic          [      Stages-1:0] valid_q;

  // Input stage
  logic signed   [      QFineW-1:0] qx_s1;
  logic signed   [      QFineW-1:0] qy_s1;
  logic signed   [   TrackPosW-1:0] mx_s1;
  logic signed   [   TrackPosW-1:0] my_s1;

  // Pieces of the products
  cross_pieces_t                    qx_my_s2;
  cross_pieces_t                    qy_mx_s2;
  cross_pieces_t                    qx_mx_s2;
  cross_pieces_t                    qy_my_s2;
  q_pieces_t                        qx_qx_s2;
  q_pieces_t                        qy_qy_s2;
  m_square_t                        mx_mx_s2;
  m_square_t                        my_my_s2;

  // Partial products
  cross_t                           qx_my_s3;
  cross_t                           qy_mx_s3;
  cross_t                           qx_mx_s3;
  cross_t                           qy_my_s3;
  q_square_t                        qx_qx_s3;
  q_square_t                        qy_qy_s3;
  m_square_t                        mx_mx_s3;
  m_square_t                        my_my_s3;

  // Parts summed over the two axes
  cross_group_t                     sx_s4;
  cross_group_t                     sd_s4;
  logic signed   [     QGroupW-1:0] q2_hh_s4;
  logic signed   [     QGroupW-1:0] q2_hl_s4;
  logic signed   [     QGroupW-1:0] q2_ll_s4;
  logic signed   [     MGroupW-1:0] m2_hh_s4;
  logic signed   [     MGroupW-1:0] m2_hl_s4;
  logic signed   [     MGroupW-1:0] m2_ll_s4;

  // Parts joined in pairs
  cross_join_t                      sx_s5;
  cross_join_t                      sd_s5;
  logic signed   [     QGroupW-1:0] q2_high_s5;
  logic signed   [      QJoinW-1:0] q2_low_s5;
  logic signed   [     MGroupW-1:0] m2_high_s5;
  logic signed   [      MJoinW-1:0] m2_low_s5;

  // Terms of one site
  logic signed   [       TermW-1:0] sx_s6;
  logic signed   [       TermW-1:0] sd_s6;
  logic signed   [      QTermW-1:0] q2_s6;
  logic signed   [      MTermW-1:0] m2_s6;

  // Upper halves of the terms and the carries of the lower halves
  logic          [    SumHighW-1:0] sx_high_s7;
  logic          [    SumHighW-1:0] sd_high_s7;
  logic          [     Q2HighW-1:0] q2_high_s7;
  logic          [     M2HighW-1:0] m2_high_s7;
  logic                             sx_carry_s7;
  logic                             sd_carry_s7;
  logic                             q2_carry_s7;
  logic                             m2_carry_s7;

  logic          [     SumLowW-1:0] sx_low_q;
  logic          [     SumLowW-1:0] sd_low_q;
  logic          [      Q2LowW-1:0] q2_low_q;
  logic          [      M2LowW-1:0] m2_low_q;
  logic          [    SumHighW-1:0] sx_high_q;
  logic          [    SumHighW-1:0] sd_high_q;
  logic          [     Q2HighW-1:0] q2_high_q;
  logic          [     M2HighW-1:0] m2_high_q;
  logic          [     IonCntW-1:0] count_q;

  logic          [       SumLowW:0] sx_low_sum;
  logic          [       SumLowW:0] sd_low_sum;
  logic          [        Q2LowW:0] q2_low_sum;
  logic          [        M2LowW:0] m2_low_sum;
  logic signed   [     RotSumW-1:0] sx_wide;
  logic signed   [     RotSumW-1:0] sd_wide;

  logic          [   ResStages-1:0] resid_stage_q;
  logic                             resid_done_q;
  logic          [     RotMagW-1:0] mag_q;
  logic          [RotResidualW-1:0] limit_q;
  logic          [      RotQ2W-1:0] res_q2_q;
  logic          [      RotM2W-1:0] res_m2_q;
  logic          [     IonCntW-1:0] res_count_q;
  logic signed   [    ResPartW-1:0] res_low_q;
  logic signed   [    ResPartW-1:0] res_high_q;
  logic          [      BoundW-1:0] bound_q;
  logic          [     RotResW-1:0] value_q;
  logic                             ok_q;
  logic          [     RotResW-1:0] value;

  function automatic q_slices_t q_slices(logic signed [QFineW-1:0] q);
    q_slices.a = SliceW'(signed'(q[QFineW-1:QLowW+BW]));
    q_slices.b = {{(SliceW - BW) {1'b0}}, q[QLowW+BW-1:QLowW]};
    q_slices.c = {{(SliceW - BW) {1'b0}}, q[QLowW-1:DW]};
    q_slices.d = {{(SliceW - DW) {1'b0}}, q[DW-1:0]};
  endfunction

  function automatic cross_pieces_t cross_pieces(logic signed [QFineW-1:0] q,
                                                 logic signed [TrackPosW-1:0] m);
    q_slices_t slices;
    logic signed [TrackPosW-MLowW-1:0] m_high;
    logic signed [MLowW:0] m_low;
    slices = q_slices(q);
    m_high = m[TrackPosW-1:MLowW];
    m_low = {1'b0, m[MLowW-1:0]};
    cross_pieces.a_mh = slices.a * m_high;
    cross_pieces.b_mh = slices.b * m_high;
    cross_pieces.a_ml = slices.a * m_low;
    cross_pieces.b_ml = slices.b * m_low;
    cross_pieces.c_mh = slices.c * m_high;
    cross_pieces.d_mh = slices.d * m_high;
    cross_pieces.c_ml = slices.c * m_low;
    cross_pieces.d_ml = slices.d * m_low;
  endfunction

  function automatic q_pieces_t q_pieces(logic signed [QFineW-1:0] q);
    q_slices_t slices;
    slices = q_slices(q);
    q_pieces.aa = slices.a * slices.a;
    q_pieces.ab = slices.a * slices.b;
    q_pieces.bb = slices.b * slices.b;
    q_pieces.ac = slices.a * slices.c;
    q_pieces.ad = slices.a * slices.d;
    q_pieces.bc = slices.b * slices.c;
    q_pieces.bd = slices.b * slices.d;
    q_pieces.cc = slices.c * slices.c;
    q_pieces.cd = slices.c * slices.d;
    q_pieces.dd = slices.d * slices.d;
  endfunction

  // Join the pieces of a cross product into its parts
  function automatic cross_t cross_join(cross_pieces_t pieces);
    cross_join.hh = (CrossPartW'(pieces.a_mh) <<< BW) + CrossPartW'(pieces.b_mh);
    cross_join.hl = (CrossPartW'(pieces.a_ml) <<< BW) + CrossPartW'(pieces.b_ml);
    cross_join.lh = (CrossPartW'(pieces.c_mh) <<< DW) + CrossPartW'(pieces.d_mh);
    cross_join.ll = (CrossPartW'(pieces.c_ml) <<< DW) + CrossPartW'(pieces.d_ml);
  endfunction

  // Join the pieces of a square; its cross pieces count twice
  function automatic q_square_t q_square_join(q_pieces_t pieces);
    q_square_join.hh = (QPartW'(pieces.aa) <<< (2 * BW)) + (QPartW'(pieces.ab) <<< (BW + 1)) +
        QPartW'(pieces.bb);
    q_square_join.hl = (QPartW'(pieces.ac) <<< (BW + DW)) + (QPartW'(pieces.ad) <<< BW) +
        (QPartW'(pieces.bc) <<< DW) + QPartW'(pieces.bd);
    q_square_join.ll = (QPartW'(pieces.cc) <<< (2 * DW)) + (QPartW'(pieces.cd) <<< (DW + 1)) +
        QPartW'(pieces.dd);
  endfunction

  function automatic m_square_t m_square_parts(logic signed [TrackPosW-1:0] m);
    logic signed [TrackPosW-MLowW-1:0] m_high;
    logic signed [MLowW:0] m_low;
    m_high = m[TrackPosW-1:MLowW];
    m_low = {1'b0, m[MLowW-1:0]};
    m_square_parts.hh = m_high * m_high;
    m_square_parts.hl = m_high * m_low;
    m_square_parts.ll = m_low * m_low;
  endfunction

  // Track the terms in flight; a clear drops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (sums_clear) begin
      valid_q <= {{(Stages - 1) {1'b0}}, sums_valid};
    end else begin
      valid_q <= {valid_q[Stages-2:0], sums_valid};
    end
  end

  // Take a site
  always_ff @(posedge clk) begin
    if (sums_valid) begin
      qx_s1 <= sums_qx;
      qy_s1 <= sums_qy;
      mx_s1 <= sums_mx;
      my_s1 <= sums_my;
    end
  end

  // Form the pieces of the products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      qx_my_s2 <= cross_pieces(qx_s1, my_s1);
      qy_mx_s2 <= cross_pieces(qy_s1, mx_s1);
      qx_mx_s2 <= cross_pieces(qx_s1, mx_s1);
      qy_my_s2 <= cross_pieces(qy_s1, my_s1);
      qx_qx_s2 <= q_pieces(qx_s1);
      qy_qy_s2 <= q_pieces(qy_s1);
      mx_mx_s2 <= m_square_parts(mx_s1);
      my_my_s2 <= m_square_parts(my_s1);
    end
  end

  // Join the pieces into the partial products
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      qx_my_s3 <= cross_join(qx_my_s2);
      qy_mx_s3 <= cross_join(qy_mx_s2);
      qx_mx_s3 <= cross_join(qx_mx_s2);
      qy_my_s3 <= cross_join(qy_my_s2);
      qx_qx_s3 <= q_square_join(qx_qx_s2);
      qy_qy_s3 <= q_square_join(qy_qy_s2);
      mx_mx_s3 <= mx_mx_s2;
      my_my_s3 <= my_my_s2;
    end
  end

  // Sum the parts of equal weight over the two axes
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sx_s4.hh <= CrossGroupW'(qx_my_s3.hh) - CrossGroupW'(qy_mx_s3.hh);
      sx_s4.hl <= CrossGroupW'(qx_my_s3.hl) - CrossGroupW'(qy_mx_s3.hl);
      sx_s4.lh <= CrossGroupW'(qx_my_s3.lh) - CrossGroupW'(qy_mx_s3.lh);
      sx_s4.ll <= CrossGroupW'(qx_my_s3.ll) - CrossGroupW'(qy_mx_s3.ll);
      sd_s4.hh <= CrossGroupW'(qx_mx_s3.hh) + CrossGroupW'(qy_my_s3.hh);
      sd_s4.hl <= CrossGroupW'(qx_mx_s3.hl) + CrossGroupW'(qy_my_s3.hl);
      sd_s4.lh <= CrossGroupW'(qx_mx_s3.lh) + CrossGroupW'(qy_my_s3.lh);
      sd_s4.ll <= CrossGroupW'(qx_mx_s3.ll) + CrossGroupW'(qy_my_s3.ll);
      q2_hh_s4 <= QGroupW'(qx_qx_s3.hh) + QGroupW'(qy_qy_s3.hh);
      q2_hl_s4 <= QGroupW'(qx_qx_s3.hl) + QGroupW'(qy_qy_s3.hl);
      q2_ll_s4 <= QGroupW'(qx_qx_s3.ll) + QGroupW'(qy_qy_s3.ll);
      m2_hh_s4 <= MGroupW'(mx_mx_s3.hh) + MGroupW'(my_my_s3.hh);
      m2_hl_s4 <= MGroupW'(mx_mx_s3.hl) + MGroupW'(my_my_s3.hl);
      m2_ll_s4 <= MGroupW'(mx_mx_s3.ll) + MGroupW'(my_my_s3.ll);
    end
  end

  // Join the parts in pairs; a square counts its cross part twice
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      sx_s5.high <= (CrossJoinW'(sx_s4.hh) <<< MLowW) + CrossJoinW'(sx_s4.hl);
      sx_s5.low  <= (CrossJoinW'(sx_s4.lh) <<< MLowW) + CrossJoinW'(sx_s4.ll);
      sd_s5.high <= (CrossJoinW'(sd_s4.hh) <<< MLowW) + CrossJoinW'(sd_s4.hl);
      sd_s5.low  <= (CrossJoinW'(sd_s4.lh) <<< MLowW) + CrossJoinW'(sd_s4.ll);
      q2_high_s5 <= q2_hh_s4;
      q2_low_s5  <= (QJoinW'(q2_hl_s4) <<< (QLowW + 1)) + QJoinW'(q2_ll_s4);
      m2_high_s5 <= m2_hh_s4;
      m2_low_s5  <= (MJoinW'(m2_hl_s4) <<< (MLowW + 1)) + MJoinW'(m2_ll_s4);
    end
  end

  // Form the terms of the site
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      sx_s6 <= (TermW'(sx_s5.high) <<< QLowW) + TermW'(sx_s5.low);
      sd_s6 <= (TermW'(sd_s5.high) <<< QLowW) + TermW'(sd_s5.low);
      q2_s6 <= (QTermW'(q2_high_s5) <<< (2 * QLowW)) + QTermW'(q2_low_s5);
      m2_s6 <= (MTermW'(m2_high_s5) <<< (2 * MLowW)) + MTermW'(m2_low_s5);
    end
  end

  // Accumulate the lower halves, then the upper halves with the carries
  assign sx_wide    = RotSumW'(sx_s6);
  assign sd_wide    = RotSumW'(sd_s6);
  assign sx_low_sum = {1'b0, sx_low_q} + {1'b0, sx_wide[SumLowW-1:0]};
  assign sd_low_sum = {1'b0, sd_low_q} + {1'b0, sd_wide[SumLowW-1:0]};
  assign q2_low_sum = {1'b0, q2_low_q} + {1'b0, q2_s6[Q2LowW-1:0]};
  assign m2_low_sum = {1'b0, m2_low_q} + {1'b0, m2_s6[M2LowW-1:0]};

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      sx_high_s7  <= sx_wide[RotSumW-1:SumLowW];
      sd_high_s7  <= sd_wide[RotSumW-1:SumLowW];
      q2_high_s7  <= Q2HighW'(q2_s6 >>> Q2LowW);
      m2_high_s7  <= M2HighW'(m2_s6 >>> M2LowW);
      sx_carry_s7 <= sx_low_sum[SumLowW];
      sd_carry_s7 <= sd_low_sum[SumLowW];
      q2_carry_s7 <= q2_low_sum[Q2LowW];
      m2_carry_s7 <= m2_low_sum[M2LowW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sx_low_q  <= '0;
      sd_low_q  <= '0;
      q2_low_q  <= '0;
      m2_low_q  <= '0;
      sx_high_q <= '0;
      sd_high_q <= '0;
      q2_high_q <= '0;
      m2_high_q <= '0;
      count_q   <= '0;
    end else if (sums_clear) begin
      sx_low_q  <= '0;
      sd_low_q  <= '0;
      q2_low_q  <= '0;
      m2_low_q  <= '0;
      sx_high_q <= '0;
      sd_high_q <= '0;
      q2_high_q <= '0;
      m2_high_q <= '0;
      count_q   <= '0;
    end else begin
      if (valid_q[5]) begin
        sx_low_q <= sx_low_sum[SumLowW-1:0];
        sd_low_q <= sd_low_sum[SumLowW-1:0];
        q2_low_q <= q2_low_sum[Q2LowW-1:0];
        m2_low_q <= m2_low_sum[M2LowW-1:0];
      end
      if (valid_q[6]) begin
        sx_high_q <= sx_high_q + sx_high_s7 + SumHighW'(sx_carry_s7);
        sd_high_q <= sd_high_q + sd_high_s7 + SumHighW'(sd_carry_s7);
        q2_high_q <= q2_high_q + q2_high_s7 + Q2HighW'(q2_carry_s7);
        m2_high_q <= m2_high_q + m2_high_s7 + M2HighW'(m2_carry_s7);
        count_q   <= count_q + 1'b1;
      end
    end
  end

  assign sums.n    = count_q;
  assign sums.sx   = {sx_high_q, sx_low_q};
  assign sums.sd   = {sd_high_q, sd_low_q};
  assign sums.q2   = {q2_high_q, q2_low_q};
  assign sums.m2   = {m2_high_q, m2_low_q};
  assign sums_busy = |valid_q;

  // Residual, one step a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_stage_q <= '0;
      resid_done_q  <= 1'b0;
    end else begin
      resid_stage_q <= {resid_stage_q[ResStages-2:0], resid_start};
      resid_done_q  <= resid_stage_q[ResStages-1];
    end
  end

  // Take the magnitude, the limit and the final sums
  always_ff @(posedge clk) begin
    if (resid_start) begin
      mag_q       <= resid_mag;
      limit_q     <= resid_limit;
      res_q2_q    <= sums.q2;
      res_m2_q    <= sums.m2;
      res_count_q <= sums.n;
    end
  end

  // Sum the lower part and scale the limit by the count
  always_ff @(posedge clk) begin
    if (resid_stage_q[0]) begin
      res_low_q <= ResPartW'(res_q2_q[ResSplit-1:0]) +
          ResPartW'({res_m2_q[ResSplit-M2Shift-1:0], M2Shift'(0)}) -
          ResPartW'({mag_q[ResSplit-MagShift-1:0], MagShift'(0)});
      bound_q <= limit_q * res_count_q;
    end
  end

  // Sum the upper part with the carry or borrow of the lower
  always_ff @(posedge clk) begin
    if (resid_stage_q[1]) begin
      res_high_q <= signed'(ResPartW'(res_q2_q[RotQ2W-1:ResSplit])) +
          signed'(ResPartW'(res_m2_q[RotM2W-1:ResSplit-M2Shift])) -
          signed'(ResPartW'(mag_q[RotMagW-1:ResSplit-MagShift])) + (res_low_q >>> ResSplit);
    end
  end

  // Clamp at zero, scale and compare
  assign value = res_high_q[ResPartW-1] ? '0 :
      RotResW'({res_high_q, res_low_q[ResSplit-1:ResShift]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= '0;
      ok_q    <= 1'b0;
    end else if (resid_stage_q[ResStages-1]) begin
      value_q <= value;
      ok_q    <= (value <= RotResW'(bound_q));
    end
  end

  assign resid_done  = resid_done_q;
  assign resid_value = value_q;
  assign resid_ok    = ok_q;

endmodule
