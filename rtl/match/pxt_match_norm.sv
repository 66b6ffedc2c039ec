// Matcher score normalization

module pxt_match_norm
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         place_valid,
    input  pxt_match_tag_t               place_tag,
    input  pxt_match_sums_t              place_sums,
    output logic                         score_valid,
    output pxt_match_tag_t               score_tag,
    output logic signed     [ScoreW-1:0] score
);

  localparam int unsigned FracW = 17;
  localparam int unsigned ExpW = $clog2(VarW);
  localparam int unsigned ScaledW = 21;
  localparam int unsigned YW18 = FracW + 1;
  localparam int unsigned CountSW = NW + 1;
  localparam int unsigned WideSqW = SqSumW + 1;

  logic           [6:1] valid_q;
  pxt_match_tag_t [6:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], place_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (place_valid) begin
      tag_q[1] <= place_tag;
    end
    for (int unsigned k = 2; k <= 6; k++) begin
      if (valid_q[k-1]) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // Products of the sums
  logic signed [          CountSW-1:0] count;
  logic signed [CountSW+CrossSumW-1:0] n_cross;
  logic signed [           2*SumW-1:0] lin_cross;
  logic signed [  CountSW+WideSqW-1:0] n_tmpl_sq;
  logic signed [           2*SumW-1:0] tmpl_lin_sq;
  logic signed [  CountSW+WideSqW-1:0] n_pix_sq;
  logic signed [           2*SumW-1:0] pix_lin_sq;

  assign count = signed'({1'b0, place_sums.n});

  pxt_match_mult #(
      .AW    (CountSW),
      .BW    (CrossSumW),
      .SliceW(13)
  ) u_mult_num_a (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (count),
      .b    (place_sums.stp),
      .p    (n_cross)
  );

  pxt_match_mult #(
      .AW    (SumW),
      .BW    (SumW),
      .SliceW(9)
  ) u_mult_num_b (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (place_sums.st),
      .b    (place_sums.sp),
      .p    (lin_cross)
  );

  pxt_match_mult #(
      .AW    (CountSW),
      .BW    (WideSqW),
      .SliceW(13)
  ) u_mult_vt_a (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (count),
      .b    (signed'({1'b0, place_sums.stt})),
      .p    (n_tmpl_sq)
  );

  pxt_match_mult #(
      .AW    (SumW),
      .BW    (SumW),
      .SliceW(9)
  ) u_mult_vt_b (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (place_sums.st),
      .b    (place_sums.st),
      .p    (tmpl_lin_sq)
  );

  pxt_match_mult #(
      .AW    (CountSW),
      .BW    (WideSqW),
      .SliceW(13)
  ) u_mult_vp_a (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (count),
      .b    (signed'({1'b0, place_sums.spp})),
      .p    (n_pix_sq)
  );

  pxt_match_mult #(
      .AW    (SumW),
      .BW    (SumW),
      .SliceW(9)
  ) u_mult_vp_b (
      .clk  (clk),
      .en_s0(place_valid),
      .en_s1(valid_q[1]),
      .en_s2(valid_q[2]),
      .en_s3(valid_q[3]),
      .a    (place_sums.sp),
      .b    (place_sums.sp),
      .p    (pix_lin_sq)
  );

  // Numerator and the two variances, exact. Each subtract is split at
  // bit 24 over two stages, because a 46-bit carry chain does not fit one.
  localparam int unsigned LowW = 24;
  localparam int unsigned HighW = NumW - LowW;

  typedef struct packed {
    logic [HighW-1:0] high_a;
    logic [HighW-1:0] high_b;
    logic [LowW:0]    low;
  } split_diff_t;

  function automatic split_diff_t diff_low(logic [NumW-1:0] a, logic [NumW-1:0] b);
    split_diff_t part;
    part.high_a = a[NumW-1:LowW];
    part.high_b = b[NumW-1:LowW];
    part.low    = {1'b0, a[LowW-1:0]} + {1'b0, ~b[LowW-1:0]} + (LowW + 1)'(1);
    return part;
  endfunction

  function automatic logic [NumW-1:0] diff_high(split_diff_t part);
    logic [HighW-1:0] high;
    high = part.high_a + ~part.high_b + HighW'(part.low[LowW]);
    return {high, part.low[LowW-1:0]};
  endfunction

  split_diff_t num_part_s4;
  split_diff_t var_tmpl_part_s4;
  split_diff_t var_pix_part_s4;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      num_part_s4      <= diff_low(NumW'(n_cross), NumW'(lin_cross));
      var_tmpl_part_s4 <= diff_low(NumW'(n_tmpl_sq), NumW'(tmpl_lin_sq));
      var_pix_part_s4  <= diff_low(NumW'(n_pix_sq), NumW'(pix_lin_sq));
    end
  end

  logic signed [NumW-1:0] num_s5;
  logic        [VarW-1:0] var_tmpl_s5;
  logic        [VarW-1:0] var_pix_s5;
  logic        [NumW-1:0] var_tmpl;
  logic        [NumW-1:0] var_pix;

  assign var_tmpl = diff_high(var_tmpl_part_s4);
  assign var_pix  = diff_high(var_pix_part_s4);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      num_s5      <= signed'(diff_high(num_part_s4));
      var_tmpl_s5 <= var_tmpl[NumW-1] ? '0 : VarW'(var_tmpl);
      var_pix_s5  <= var_pix[NumW-1] ? '0 : VarW'(var_pix);
    end
  end

  // Reciprocal square roots of both variances
  localparam int unsigned RsqrtTagW = $bits(pxt_match_tag_t) + NumW;

  logic                 tmpl_valid;
  logic                 tmpl_zero;
  logic [     YW18-1:0] tmpl_y;
  logic [     ExpW-1:0] tmpl_exp;
  logic [RsqrtTagW-1:0] tmpl_tag;
  logic                 pix_zero;
  logic [     YW18-1:0] pix_y;
  logic [     ExpW-1:0] pix_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  // The pixel side runs in step with the template side, which carries the tag
  logic                 pix_valid;
  logic                 pix_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  pxt_rsqrt #(
      .InW (VarW),
      .TagW(RsqrtTagW)
  ) u_rsqrt_tmpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[6]),
      .in_x     (var_tmpl_s5),
      .in_tag   ({tag_q[6], num_s5}),
      .out_valid(tmpl_valid),
      .out_zero (tmpl_zero),
      .out_y    (tmpl_y),
      .out_exp  (tmpl_exp),
      .out_tag  (tmpl_tag)
  );

  pxt_rsqrt #(
      .InW (VarW),
      .TagW(1)
  ) u_rsqrt_pix (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[6]),
      .in_x     (var_pix_s5),
      .in_tag   (1'b0),
      .out_valid(pix_valid),
      .out_zero (pix_zero),
      .out_y    (pix_y),
      .out_exp  (pix_exp),
      .out_tag  (pix_tag)
  );

  // Scale: score = num * y_t * y_p * 2^-(exp_t + exp_p). Each product by a
  // reciprocal root is formed from two halves of the root over two stages.
  localparam int unsigned HalfW = YW18 / 2;
  localparam int unsigned PartW = ScaledW + HalfW + 1;
  localparam int unsigned ProdW = ScaledW + YW18 + 1;

  logic           [        6:1]           out_valid_q;
  pxt_match_tag_t [        6:1]           out_tag_q;
  logic           [        6:1]           zero_q;
  logic signed    [   NumW-1:0]           num_r1;
  logic           [     ExpW:0]           shift_r1;
  logic           [   YW18-1:0]           tmpl_y_r1;
  logic           [   YW18-1:0]           tmpl_y_r2;
  logic           [        4:1][YW18-1:0] pix_y_q;
  logic signed    [ScaledW-1:0]           scaled_r2;
  logic signed    [  PartW-1:0]           first_low_r3;
  logic signed    [  PartW-1:0]           first_high_r3;
  logic signed    [ScaledW-1:0]           first_r4;
  logic signed    [  PartW-1:0]           second_low_r5;
  logic signed    [  PartW-1:0]           second_high_r5;
  logic signed    [ScaledW-1:0]           second_r6;
  logic signed    [ ScoreW-1:0]           score_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[5:1], tmpl_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (tmpl_valid) begin
      out_tag_q[1] <= tmpl_tag[RsqrtTagW-1:NumW];
      zero_q[1]    <= tmpl_zero || pix_zero;
      num_r1       <= signed'(tmpl_tag[NumW-1:0]);
      shift_r1     <= (ExpW + 1)'(tmpl_exp) + (ExpW + 1)'(pix_exp);
      tmpl_y_r1    <= tmpl_y;
      pix_y_q[1]   <= pix_y;
    end
    for (int unsigned k = 2; k <= 6; k++) begin
      if (out_valid_q[k-1]) begin
        out_tag_q[k] <= out_tag_q[k-1];
        zero_q[k]    <= zero_q[k-1];
      end
    end
    for (int unsigned k = 2; k <= 4; k++) begin
      if (out_valid_q[k-1]) begin
        pix_y_q[k] <= pix_y_q[k-1];
      end
    end
  end

  logic signed [NumW+FracW-1:0] num_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  // num is at most sqrt(vt * vp), so the scaled value stays below 4.0
  logic signed [NumW+FracW-1:0] num_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  assign num_wide    = (NumW + FracW)'(num_r1) <<< FracW;
  assign num_shifted = num_wide >>> shift_r1;

  always_ff @(posedge clk) begin
    if (out_valid_q[1]) begin
      scaled_r2 <= ScaledW'(num_shifted);
      tmpl_y_r2 <= tmpl_y_r1;
    end
  end

  function automatic logic signed [ScaledW-1:0] join_halves(logic signed [PartW-1:0] low,
                                                            logic signed [PartW-1:0] high);
    logic signed [ProdW-1:0] product;
    product = (ProdW'(high) <<< HalfW) + ProdW'(low);
    return ScaledW'(product >>> FracW);
  endfunction

  always_ff @(posedge clk) begin
    if (out_valid_q[2]) begin
      first_low_r3  <= scaled_r2 * signed'({1'b0, tmpl_y_r2[HalfW-1:0]});
      first_high_r3 <= scaled_r2 * signed'({1'b0, tmpl_y_r2[YW18-1:HalfW]});
    end
    if (out_valid_q[3]) begin
      first_r4 <= join_halves(first_low_r3, first_high_r3);
    end
    if (out_valid_q[4]) begin
      second_low_r5  <= first_r4 * signed'({1'b0, pix_y_q[4][HalfW-1:0]});
      second_high_r5 <= first_r4 * signed'({1'b0, pix_y_q[4][YW18-1:HalfW]});
    end
    if (out_valid_q[5]) begin
      second_r6 <= join_halves(second_low_r5, second_high_r5);
    end
  end

  // Round to Q1.15 and saturate
  logic signed [ScaledW-1:0] rounded;
  assign rounded = (second_r6 + ScaledW'(2)) >>> 2;

  always_ff @(posedge clk) begin
    if (out_valid_q[6]) begin
      if (zero_q[6]) begin
        score_q <= '0;
      end else if (rounded > ScaledW'(32767)) begin
        score_q <= ScoreW'(32767);
      end else if (rounded < -ScaledW'(32768)) begin
        score_q <= ScoreW'(-32768);
      end else begin
        score_q <= ScoreW'(rounded);
      end
    end
  end

  logic           score_valid_q;
  pxt_match_tag_t score_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_valid_q <= 1'b0;
    end else begin
      score_valid_q <= out_valid_q[6];
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[6]) begin
      score_tag_q <= out_tag_q[6];
    end
  end

  assign score_valid = score_valid_q;
  assign score_tag   = score_tag_q;
  assign score       = score_q;

endmodule
