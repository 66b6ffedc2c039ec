// Detector column sums

module pxt_det_colsum
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ctrl_all_clear,
    input  logic         [RadiusW-1:0]              ctrl_colsum_radius,
    input  logic                                    seq_colsum_valid,
    input  pxt_det_tag_t                            seq_colsum_tag,
    input  logic         [        1:0][   PixW-1:0] seq_colsum_enter,
    input  logic         [        1:0][   PixW-1:0] seq_colsum_centre,
    input  logic         [        1:0][   PixW-1:0] seq_colsum_leave,
    output logic                                    colsum_box_valid,
    output pxt_det_tag_t                            colsum_box_tag,
    output logic         [        1:0][ColSumW-1:0] colsum_box_sum,
    output logic         [        1:0][   PixW-1:0] colsum_box_pix
);

  localparam int unsigned AddrW = $clog2(MaxPairs);
  localparam int unsigned MultW = RadiusW + 1;

  logic                                  valid_s1;
  pxt_det_tag_t                          tag_s1;
  logic         [      1:0][ColSumW-1:0] delta_s1;
  logic         [      1:0][   PixW-1:0] pix_s1;

  logic                                  valid_s2;
  pxt_det_tag_t                          tag_s2;
  logic         [      1:0][ColSumW-1:0] delta_s2;
  logic         [      1:0][   PixW-1:0] pix_s2;
  logic         [      1:0][ColSumW-1:0] old_s2;

  logic                                  valid_s3;
  logic         [      1:0][ColSumW-1:0] ram_rd_data;
  logic                                  ram_wr_en;
  logic         [MultW-1:0]              init_weight;
  logic         [      1:0][ColSumW-1:0] delta;

  assign init_weight = MultW'(ctrl_colsum_radius) + MultW'(1);

  // Change of the column sum for this row
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (seq_colsum_tag.init) begin
        delta[lane] = ColSumW'($signed(seq_colsum_enter[lane]) * $signed({1'b0, init_weight}));
      end else if (seq_colsum_tag.sub) begin
        delta[lane] = ColSumW'($signed(seq_colsum_enter[lane])) -
            ColSumW'($signed(seq_colsum_leave[lane]));
      end else begin
        delta[lane] = ColSumW'($signed(seq_colsum_enter[lane]));
      end
    end
  end

  // Stage 1: read the old sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= seq_colsum_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_colsum_valid) begin
      tag_s1   <= seq_colsum_tag;
      delta_s1 <= delta;
      pix_s1   <= seq_colsum_centre;
    end
  end

  // Stage 2: register the RAM output
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2   <= tag_s1;
      delta_s2 <= delta_s1;
      pix_s2   <= pix_s1;
      old_s2   <= ram_rd_data;
    end
  end

  // Stage 3: new sums, written back and passed on
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      colsum_box_tag <= tag_s2;
      colsum_box_pix <= pix_s2;
      for (int lane = 0; lane < 2; lane++) begin
        colsum_box_sum[lane] <= (tag_s2.init ? '0 : old_s2[lane]) + delta_s2[lane];
      end
    end
  end

  assign colsum_box_valid = valid_s3;
  assign ram_wr_en = valid_s3 &&
      ((colsum_box_tag.kind == PassPrologue) || (colsum_box_tag.kind == PassMain));

  pxt_ram_1r1w #(
      .Depth(MaxPairs),
      .Width(2 * ColSumW)
  ) u_colsum_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(AddrW'(colsum_box_tag.m)),
      .wr_data(colsum_box_sum),
      .rd_en  (seq_colsum_valid),
      .rd_addr(AddrW'(seq_colsum_tag.m)),
      .rd_data(ram_rd_data)
  );

endmodule
