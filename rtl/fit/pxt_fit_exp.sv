// Separable Gaussian factor unit

module pxt_fit_exp
  import pxt_fit_pkg::*;
#(
    parameter int unsigned TagW = 8,
    parameter bit          Full = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed     [       11:0] in_coord,
    input  logic signed     [FitPosW-1:0] in_pos,
    input  logic            [InvSigW-1:0] in_inv_sigma,
    // Only the own model's factors depend on the round's kind
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          width,
    input  logic            [ RatioW-1:0] in_ratio,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [   TagW-1:0] in_tag,
    output logic                          out_valid,
    output pxt_fit_factor_t               out_factor,
    output logic            [   TagW-1:0] out_tag
);

  localparam int unsigned Latency = 11;
  localparam int unsigned OffW = 21;
  localparam int unsigned SqW = 24;
  localparam logic signed [SqW-1:0] SqLimit = SqW'(576 * 2048);

  logic [Latency-1:0] valid_q;
  logic signed [FitPosW+1:0] offset;
  logic signed [OffW-1:0] offset_q;
  logic [InvSigW-1:0] inv_sigma_q;
  logic u_valid;
  logic signed [UW-1:0] u;
  logic sq_valid;
  logic signed [SqW-1:0] sq;
  logic far_q;
  logic [29:0] entry_q;
  logic [10:0] frac_q;
  logic [GW-1:0] g_q;
  logic [22:0] drop;
  logic [GW-1:0] g_dd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  // Offset from the centre, saturated to 64 pixels
  always_comb begin
    offset = (FitPosW + 2)'(in_coord) <<< FitPosFrac;
    offset = offset - (FitPosW + 2)'(in_pos);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (offset > (FitPosW + 2)'((1 << (OffW - 1)) - 1)) begin
        offset_q <= {1'b0, {(OffW - 1) {1'b1}}};
      end else if (offset < -(FitPosW + 2)'(1 << (OffW - 1))) begin
        offset_q <= {1'b1, {(OffW - 1) {1'b0}}};
      end else begin
        offset_q <= OffW'(offset);
      end
      inv_sigma_q <= in_inv_sigma;
    end
  end

  // Scale by 1/sigma
  pxt_fit_mul #(
      .AW   (OffW),
      .BW   (InvSigW + 1),
      .Shift(16),
      .OutW (UW)
  ) u_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[0]),
      .a       (offset_q),
      .b       ({1'b0, inv_sigma_q}),
      .p       (u)
  );

  // Square: 16 u^2 with 11 fraction bits
  pxt_fit_mul #(
      .AW   (UW),
      .BW   (UW),
      .Shift(13),
      .OutW (SqW)
  ) u_square (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(u_valid),
      .a       (u),
      .b       (u),
      .p       (sq)
  );

  // Look up the table
  always_ff @(posedge clk) begin
    if (sq_valid) begin
      far_q   <= sq >= SqLimit;
      entry_q <= pxt_fit_tables_pkg::exp_entry(sq[20:11]);
      frac_q  <= sq[10:0];
    end
  end

  // Interpolate
  assign drop = 23'(entry_q[11:0]) * 23'(frac_q) + 23'(1024);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (far_q) begin
        g_q <= '0;
      end else begin
        g_q <= entry_q[29:12] - GW'(drop >> 11);
      end
    end
  end

  // Products g u and g^2, then g^2 u and g^2 u^2, for the own model only.
  // A width round puts w = t r in place of u, with t = u^2 / 2 and the
  // ratio r = 2^k / s of the axis.
  if (Full) begin : g_full
    logic prod_valid;
    logic [UW-1:0] u_d;
    logic [RatioW-1:0] ratio_q;
    logic [RatioW-1:0] ratio_d;
    logic signed [WFacW-1:0] w;
    logic signed [WFacW-1:0] factor;
    logic signed [UW-1:0] gu;
    logic signed [UW-1:0] g2;
    logic [GW-1:0] g_d;
    logic [UW-1:0] gu_d;
    logic [UW-1:0] g2_d;
    logic signed [UW-1:0] g2u;
    logic signed [UW-1:0] g2u2;

    assign prod_valid = valid_q[8];

    pxt_fit_delay #(
        .Width(UW),
        .Depth(4)
    ) u_u_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(u_valid),
        .in_data (u),
        .out_data(u_d)
    );

    always_ff @(posedge clk) begin
      if (in_valid) begin
        ratio_q <= in_ratio;
      end
    end

    pxt_fit_delay #(
        .Width(RatioW),
        .Depth(4)
    ) u_ratio_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[0]),
        .in_data (ratio_q),
        .out_data(ratio_d)
    );

    // Scale t, which the square holds with 16 fraction bits
    pxt_fit_mul #(
        .AW   (SqW),
        .BW   (RatioW + 1),
        .Shift(16 + RatioFrac - UFrac),
        .OutW (WFacW)
    ) u_w (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(sq_valid),
        .a       (sq),
        .b       ({1'b0, ratio_d}),
        .p       (w)
    );

    // The kind is held for the whole round, while the pipeline is empty
    assign factor = width ? w : WFacW'($signed(u_d));

    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (WFacW),
        .Shift(UFrac),
        .OutW (UW)
    ) u_gu (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[6]),
        .a       ({1'b0, g_q}),
        .b       (factor),
        .p       (gu)
    );

    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (GW + 1),
        .Shift(GFrac),
        .OutW (UW)
    ) u_g2 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[6]),
        .a       ({1'b0, g_q}),
        .b       ({1'b0, g_q}),
        .p       (g2)
    );

    pxt_fit_delay #(
        .Width(GW),
        .Depth(2)
    ) u_g_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[6]),
        .in_data (g_q),
        .out_data(g_d)
    );

    pxt_fit_mul #(
        .AW   (GW + 1),
        .BW   (UW),
        .Shift(GFrac),
        .OutW (UW)
    ) u_g2u (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(prod_valid),
        .a       ({1'b0, g_d}),
        .b       (gu),
        .p       (g2u)
    );

    pxt_fit_mul #(
        .AW   (UW),
        .BW   (UW),
        .Shift(GFrac),
        .OutW (UW)
    ) u_g2u2 (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(prod_valid),
        .a       (gu),
        .b       (gu),
        .p       (g2u2)
    );

    pxt_fit_delay #(
        .Width(GW + UW + UW),
        .Depth(2)
    ) u_prod_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(prod_valid),
        .in_data ({g_d, gu, g2}),
        .out_data({g_dd, gu_d, g2_d})
    );

    always_comb begin
      out_factor.g    = g_dd;
      out_factor.gu   = gu_d;
      out_factor.g2   = g2_d;
      out_factor.g2u  = g2u;
      out_factor.g2u2 = g2u2;
    end
  end else begin : g_plain
    pxt_fit_delay #(
        .Width(GW),
        .Depth(4)
    ) u_g_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[6]),
        .in_data (g_q),
        .out_data(g_dd)
    );

    always_comb begin
      out_factor   = '0;
      out_factor.g = g_dd;
    end
  end

  pxt_fit_delay #(
      .Width(TagW),
      .Depth(Latency)
  ) u_tag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_data (in_tag),
      .out_data(out_tag)
  );

  assign u_valid   = valid_q[2];
  assign sq_valid  = valid_q[4];
  assign out_valid = valid_q[Latency-1];

endmodule
