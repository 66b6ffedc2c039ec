// Detector horizontal Gaussian

module pxt_det_hgauss
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ctrl_all_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only its own fields of the frame parameters
    input  pxt_det_params_t                   ctrl_gauss_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              box_gauss_valid,
    input  pxt_det_tag_t                      box_gauss_tag,
    input  logic            [1:0][  PixW-1:0] box_gauss_diff,
    input  logic            [1:0][  PixW-1:0] box_gauss_bg,
    output logic                              hgauss_vgauss_valid,
    output pxt_det_tag_t                      hgauss_vgauss_tag,
    output logic            [1:0][HorizW-1:0] hgauss_vgauss_horiz,
    output logic            [1:0][  PixW-1:0] hgauss_vgauss_bg
);

  localparam int unsigned Elems = 2 * GaussPairs;
  localparam int unsigned Stages = 4;
  localparam int unsigned PreW = PixW + 1;
  localparam int unsigned MulW = PreW + TapW + 1;
  localparam int unsigned AccW = MulW + 2;

  logic                                            win_valid;
  pxt_det_tag_t                                    win_tag;
  logic         [ Elems-1:0][  PixW-1:0]           win_taps;
  logic         [       1:0][  PixW-1:0]           win_bg;

  logic         [Stages-1:0]                       valid_q;
  pxt_det_tag_t [Stages-1:0]                       tag_q;
  logic         [Stages-1:0][       1:0][PixW-1:0] bg_q;

  logic         [       1:0][       3:0][PreW-1:0] pre_s1;
  logic         [       1:0][       3:0][MulW-1:0] prod_s2;
  logic         [       1:0][       1:0][AccW-1:0] half_s3;
  logic         [       1:0][HorizW-1:0]           horiz_s4;
  logic         [       1:0][  AccW-1:0]           total;

  pxt_det_hwin #(
      .Pairs(GaussPairs),
      .DataW(PixW),
      .PassW(PixW)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_clear(ctrl_all_clear),
      .ctrl_win_width(ctrl_gauss_params.width),
      .in_valid      (box_gauss_valid),
      .in_tag        (box_gauss_tag),
      .in_data       (box_gauss_diff),
      .in_pass       (box_gauss_bg),
      .out_valid     (win_valid),
      .out_tag       (win_tag),
      .out_taps      (win_taps),
      .out_pass      (win_bg)
  );

  // Pass the valid, tag and background down the stages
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
      bg_q[0]  <= win_bg;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
        bg_q[stage]  <= bg_q[stage-1];
      end
    end
  end

  // Stage 1: fold the symmetric taps, pixel 2m sits at the centre tap
  always_ff @(posedge clk) begin
    if (win_valid) begin
      for (int lane = 0; lane < 2; lane++) begin
        pre_s1[lane][0] <= PreW'($signed(win_taps[GaussCentre+lane]));
        for (int offset = 1; offset < 4; offset++) begin
          pre_s1[lane][offset] <= PreW'($signed(win_taps[GaussCentre+lane-offset])) +
              PreW'($signed(win_taps[GaussCentre+lane+offset]));
        end
      end
    end
  end

  // Stage 2: tap products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int offset = 0; offset < 4; offset++) begin
          prod_s2[lane][offset] <=
              MulW'($signed(pre_s1[lane][offset]) * $signed({1'b0, ctrl_gauss_params.tap[offset]}));
        end
      end
    end
  end

  // Stage 3: first adder level
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < 2; lane++) begin
        half_s3[lane][0] <= AccW'($signed(prod_s2[lane][0])) + AccW'($signed(prod_s2[lane][1]));
        half_s3[lane][1] <= AccW'($signed(prod_s2[lane][2])) + AccW'($signed(prod_s2[lane][3]));
      end
    end
  end

  // Stage 4: round and scale
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      total[lane] = half_s3[lane][0] + half_s3[lane][1] + AccW'(128);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < 2; lane++) begin
        horiz_s4[lane] <= total[lane][HorizW+7:8];
      end
    end
  end

  assign hgauss_vgauss_valid = valid_q[3];
  assign hgauss_vgauss_tag   = tag_q[3];
  assign hgauss_vgauss_horiz = horiz_s4;
  assign hgauss_vgauss_bg    = bg_q[3];

endmodule
