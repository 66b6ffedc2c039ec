// Detector box background

module pxt_det_box
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ctrl_all_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only its own fields of the frame parameters
    input  pxt_det_params_t                    ctrl_box_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               colsum_box_valid,
    input  pxt_det_tag_t                       colsum_box_tag,
    input  logic            [1:0][ColSumW-1:0] colsum_box_sum,
    input  logic            [1:0][   PixW-1:0] colsum_box_pix,
    output logic                               box_gauss_valid,
    output pxt_det_tag_t                       box_gauss_tag,
    output logic            [1:0][   PixW-1:0] box_gauss_diff,
    output logic            [1:0][   PixW-1:0] box_gauss_bg
);

  localparam int unsigned Elems = 2 * BoxPairs;
  localparam int unsigned Terms = 14;
  localparam int unsigned Stages = 7;
  localparam int unsigned PartialW = BoxSumW + 8;
  localparam int unsigned RecipHiLsb = 8;
  localparam int unsigned RecipMidLsb = 4;
  localparam int unsigned DiffW = PixW + 1;

  typedef logic [1:0][BoxSumW-1:0] box_pair_t;

  logic                                               win_valid;
  pxt_det_tag_t                                       win_tag;
  logic         [  Elems-1:0][ ColSumW-1:0]           win_taps;
  logic         [        1:0][    PixW-1:0]           win_pix;
  logic         [RadiusW-1:0]                         radius;

  logic         [ Stages-1:0]                         valid_q;
  pxt_det_tag_t [ Stages-1:0]                         tag_q;
  logic         [ Stages-1:0][         1:0][PixW-1:0] pix_q;

  logic         [Terms/2-1:0][ BoxSumW-1:0]           pairs_s1;
  logic         [        1:0][ BoxSumW-1:0]           edge_s1;
  logic         [        1:0][ BoxSumW-1:0]           half_s2;
  logic         [        1:0][ BoxSumW-1:0]           edge_s2;
  box_pair_t                                          sum_s3;
  logic         [ RecipW-1:0]                         recip_s3;
  logic         [        1:0][PartialW-1:0]           part_hi_s4;
  logic         [        1:0][PartialW-1:0]           part_mid_s4;
  logic         [        1:0][PartialW-1:0]           part_lo_s4;
  logic         [        1:0][ProductW-1:0]           prod_s5;
  logic         [        1:0][    PixW-1:0]           bg_s6;
  logic         [        1:0][    PixW-1:0]           bg_s7;
  logic         [        1:0][    PixW-1:0]           diff_s7;

  logic         [  Terms-1:0][ BoxSumW-1:0]           masked;
  logic         [        1:0][ProductW-1:0]           shifted;
  logic         [        1:0][    PixW-1:0]           bg_next;
  logic         [        1:0][   DiffW-1:0]           diff;
  logic         [        1:0][    PixW-1:0]           diff_next;

  assign radius = ctrl_box_params.radius;

  pxt_det_hwin #(
      .Pairs(BoxPairs),
      .DataW(ColSumW),
      .PassW(PixW)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_clear(ctrl_all_clear),
      .ctrl_win_width(ctrl_box_params.width),
      .in_valid      (colsum_box_valid),
      .in_tag        (colsum_box_tag),
      .in_data       (colsum_box_sum),
      .in_pass       (colsum_box_pix),
      .out_valid     (win_valid),
      .out_tag       (win_tag),
      .out_taps      (win_taps),
      .out_pass      (win_pix)
  );

  // Pass the valid, tag and centre pixels down the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], win_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (win_valid) begin
      tag_q[0] <= win_tag;
      pix_q[0] <= win_pix;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
        pix_q[stage] <= pix_q[stage-1];
      end
    end
  end

  // Keep the taps shared by both pixels of the pair, offsets -r+1..r
  always_comb begin
    for (int term = 0; term < Terms; term++) begin
      if ((term + 2 > BoxCentre - int'(radius)) && (term + 2 <= BoxCentre + int'(radius))) begin
        masked[term] = BoxSumW'($signed(win_taps[term+2]));
      end else begin
        masked[term] = '0;
      end
    end
  end

  // Stage 1: first adder level and the two edge taps
  always_ff @(posedge clk) begin
    if (win_valid) begin
      for (int term = 0; term < Terms / 2; term++) begin
        pairs_s1[term] <= masked[2*term] + masked[2*term+1];
      end
      edge_s1[0] <= BoxSumW'($signed(win_taps[BoxCentre-int'(radius)]));
      edge_s1[1] <= BoxSumW'($signed(win_taps[BoxCentre+1+int'(radius)]));
    end
  end

  // Stage 2: two more adder levels
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      half_s2[0] <= (pairs_s1[0] + pairs_s1[1]) + (pairs_s1[2] + pairs_s1[3]);
      half_s2[1] <= (pairs_s1[4] + pairs_s1[5]) + pairs_s1[6];
      edge_s2    <= edge_s1;
    end
  end

  // Stage 3: box sums of both pixels, and a local copy of the reciprocal so
  // that the multiplier operand starts at a nearby flop
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < 2; lane++) begin
        sum_s3[lane] <= half_s2[0] + half_s2[1] + edge_s2[lane];
      end
      recip_s3 <= ctrl_box_params.recip;
    end
  end

  // Stage 4: partial products with the reciprocal
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < 2; lane++) begin
        part_hi_s4[lane] <= PartialW'($signed(
            sum_s3[lane]
        ) * $signed(
            {1'b0, recip_s3[RecipW-1:RecipHiLsb]}
        ));
        part_mid_s4[lane] <= PartialW'($signed(
            sum_s3[lane]
        ) * $signed(
            {1'b0, recip_s3[RecipHiLsb-1:RecipMidLsb]}
        ));
        part_lo_s4[lane] <= PartialW'($signed(
            sum_s3[lane]
        ) * $signed(
            {1'b0, recip_s3[RecipMidLsb-1:0]}
        ));
      end
    end
  end

  // Stage 5: full product, rounded
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int lane = 0; lane < 2; lane++) begin
        prod_s5[lane] <= (ProductW'($signed(part_hi_s4[lane])) <<< RecipHiLsb) +
            (ProductW'($signed(part_mid_s4[lane])) <<< RecipMidLsb) +
            ProductW'($signed(part_lo_s4[lane])) + ProductW'(32768);
      end
    end
  end

  // Saturate the background and the difference to 16 bits
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      shifted[lane] = $signed(prod_s5[lane]) >>> 16;
      if (shifted[lane][ProductW-1:PixW-1] == '0 || shifted[lane][ProductW-1:PixW-1] == '1) begin
        bg_next[lane] = shifted[lane][PixW-1:0];
      end else begin
        bg_next[lane] = shifted[lane][ProductW-1] ? PixSatLow : PixSatHigh;
      end
      diff[lane] = DiffW'($signed(pix_q[5][lane])) - DiffW'($signed(bg_s6[lane]));
      if (diff[lane][DiffW-1] == diff[lane][DiffW-2]) begin
        diff_next[lane] = diff[lane][PixW-1:0];
      end else begin
        diff_next[lane] = diff[lane][DiffW-1] ? PixSatLow : PixSatHigh;
      end
    end
  end

  // Stage 6: background
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      bg_s6 <= bg_next;
    end
  end

  // Stage 7: background-subtracted pixel
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      bg_s7   <= bg_s6;
      diff_s7 <= diff_next;
    end
  end

  assign box_gauss_valid = valid_q[6];
  assign box_gauss_tag   = tag_q[6];
  assign box_gauss_diff  = diff_s7;
  assign box_gauss_bg    = bg_s7;

endmodule
