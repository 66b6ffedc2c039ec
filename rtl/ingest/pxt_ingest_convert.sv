// Ingest pixel conversion

module pxt_ingest_convert
  import pxt_pkg::*;
#(
    parameter int unsigned SideW = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pix_valid,
    input  logic [SideW-1:0] pix_side,
    input  logic [ PixW-1:0] pix_raw,
    input  logic [ PixW-1:0] pix_offset,
    input  logic [GainW-1:0] pix_gain,
    output logic             code_valid,
    output logic [SideW-1:0] code_side,
    output logic [ PixW-1:0] code_data,
    output logic             code_flagged
);

  localparam int unsigned DiffW = PixW + 1;
  localparam int unsigned ProdW = DiffW + GainW + 1;
  localparam int unsigned RoundShift = 8;
  localparam int unsigned LevelW = ProdW - RoundShift;
  localparam logic signed [ProdW-1:0] RoundHalf = ProdW'(1 << (RoundShift - 1));
  localparam logic signed [LevelW-1:0] LevelMax = LevelW'(32766);
  localparam logic signed [LevelW-1:0] LevelMin = -LevelW'(32767);
  localparam logic [PixW-1:0] RawMax = '1;

  logic                     valid_s1;
  logic        [ SideW-1:0] side_s1;
  logic        [  PixW-1:0] raw_s1;
  logic        [  PixW-1:0] offset_s1;
  logic        [ GainW-1:0] gain_s1;

  logic                     valid_s2;
  logic        [ SideW-1:0] side_s2;
  logic signed [ DiffW-1:0] diff_s2;
  logic        [ GainW-1:0] gain_s2;
  logic                     raw_max_s2;

  logic                     valid_s3;
  logic        [ SideW-1:0] side_s3;
  logic signed [ ProdW-1:0] prod_s3;
  logic                     raw_max_s3;

  // The bits below the rounding shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ ProdW-1:0] rounded_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LevelW-1:0] level_s3;
  logic        [  PixW-1:0] code_s3;

  logic                     valid_s4;
  logic        [ SideW-1:0] side_s4;
  logic        [  PixW-1:0] code_s4;
  logic                     flagged_s4;

  // Advance the control every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      side_s1  <= '0;
      valid_s2 <= 1'b0;
      side_s2  <= '0;
      valid_s3 <= 1'b0;
      side_s3  <= '0;
      valid_s4 <= 1'b0;
      side_s4  <= '0;
    end else begin
      valid_s1 <= pix_valid;
      side_s1  <= pix_side;
      valid_s2 <= valid_s1;
      side_s2  <= side_s1;
      valid_s3 <= valid_s2;
      side_s3  <= side_s2;
      valid_s4 <= valid_s3;
      side_s4  <= side_s3;
    end
  end

  // Register the pixel and its calibration
  always_ff @(posedge clk) begin
    if (pix_valid) begin
      raw_s1    <= pix_raw;
      offset_s1 <= pix_offset;
      gain_s1   <= pix_gain;
    end
  end

  // Subtract the offset
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      diff_s2    <= $signed({1'b0, raw_s1}) - $signed({1'b0, offset_s1});
      gain_s2    <= gain_s1;
      raw_max_s2 <= (raw_s1 == RawMax);
    end
  end

  // Apply the gain
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      prod_s3    <= ProdW'(diff_s2) * $signed({1'b0, gain_s2});
      raw_max_s3 <= raw_max_s2;
    end
  end

  // Round and saturate
  always_comb begin
    rounded_s3 = prod_s3 + RoundHalf;
    level_s3   = rounded_s3[ProdW-1:RoundShift];
    if (raw_max_s3 || level_s3 > LevelMax) begin
      code_s3 = PixSatHigh;
    end else if (level_s3 < LevelMin) begin
      code_s3 = PixSatLow;
    end else begin
      code_s3 = level_s3[PixW-1:0];
    end
  end

  // Register the code and its flag
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      code_s4    <= code_s3;
      flagged_s4 <= (code_s3 == PixSatHigh) || (code_s3 == PixSatLow);
    end
  end

  assign code_valid   = valid_s4;
  assign code_side    = side_s4;
  assign code_data    = code_s4;
  assign code_flagged = valid_s4 && flagged_s4;

endmodule
