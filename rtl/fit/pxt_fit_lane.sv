// Model lane of the row pipeline

module pxt_fit_lane
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
#(
    parameter int unsigned TagW = 1,
    parameter bit          Full = 1'b0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  logic signed     [           11:0]           in_coord,
    input  logic signed     [    FitPosW-1:0]           in_pos,
    input  logic            [    InvSigW-1:0]           in_inv_sigma,
    input  logic                                        width,
    input  logic            [     RatioW-1:0]           in_ratio,
    input  logic            [       TagW-1:0]           in_tag,
    output logic                                        row_valid,
    output pxt_fit_factor_t                             row_factor,
    output logic            [       TagW-1:0]           row_tag,
    input  pxt_fit_agx_t    [MaxTmplSize-1:0]           col_agx,
    output logic signed     [MaxTmplSize-1:0][ValW-1:0] model
);

  // Row factor
  pxt_fit_exp #(
      .TagW(TagW),
      .Full(Full)
  ) u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_coord    (in_coord),
      .in_pos      (in_pos),
      .in_inv_sigma(in_inv_sigma),
      .width       (width),
      .in_ratio    (in_ratio),
      .in_tag      (in_tag),
      .out_valid   (row_valid),
      .out_factor  (row_factor),
      .out_tag     (row_tag)
  );

  // Row factor times each column's amplitude and factor, Q15.8
  for (genvar c = 0; c < MaxTmplSize; c++) begin : g_col
    pxt_fit_mul #(
        .AW   (AgxW + 1),
        .BW   (GW + 1),
        .Shift(AgxFrac + GFrac - ValFrac),
        .OutW (ValW)
    ) u_model (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(row_valid),
        .a       ({1'b0, col_agx[c]}),
        .b       ({1'b0, row_factor.g}),
        .p       (model[c])
    );
  end

endmodule
