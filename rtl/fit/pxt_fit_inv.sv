// Reciprocal of a positive Q8.24 pivot

module pxt_fit_inv #(
    parameter int unsigned InW  = 32,
    parameter int unsigned Frac = 24,
    parameter int unsigned OutW = 42
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [ InW-1:0] in_value,
    output logic signed [OutW-1:0] out_inv
);

  localparam int unsigned MantW = 24;
  localparam int unsigned PosW = $clog2(InW);

  logic [PosW-1:0] msb;
  logic [MantW-1:0] norm;
  logic norm_valid_q;
  logic [MantW-1:0] mant_q;
  logic [PosW-1:0] msb_q;
  logic [PosW-1:0] msb_d;
  logic recip_valid;
  logic [MantW+1:0] recip;
  logic signed [OutW+MantW:0] wide;
  logic signed [OutW-1:0] sat;

  // Normalize to [0.5, 1). A value of zero or below goes as 0.5, which only
  // a singular system produces.
  always_comb begin
    msb = '0;
    for (int i = 0; i < InW; i++) begin
      if (in_value[i]) begin
        msb = PosW'(i);
      end
    end
    norm = MantW'((in_value << (PosW'(InW - 1) - msb)) >> (InW - MantW));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_value <= 0) begin
        mant_q <= {1'b1, {(MantW - 1) {1'b0}}};
        msb_q  <= '0;
      end else begin
        mant_q <= norm;
        msb_q  <= msb;
      end
    end
  end

  pxt_recip #(
      .W(MantW)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_q),
      .in_mant  (mant_q),
      .out_valid(recip_valid),
      .out_recip(recip)
  );

  pxt_fit_delay #(
      .Width(PosW),
      .Depth(11)
  ) u_msb_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(norm_valid_q),
      .in_data (msb_q),
      .out_data(msb_d)
  );

  // 1/v = (1/m) * 2^(Frac - 1 - msb) in units of 2^-Frac
  always_comb begin
    wide = (OutW + MantW + 1)'({1'b0, recip});
    if (msb_d <= PosW'(Frac - 1)) begin
      wide = wide <<< (PosW'(Frac - 1) - msb_d);
    end else begin
      wide = wide >>> (msb_d - PosW'(Frac - 1));
    end
    if (wide > $signed((OutW + MantW + 1)'({1'b0, {(OutW - 1) {1'b1}}}))) begin
      sat = {1'b0, {(OutW - 1) {1'b1}}};
    end else begin
      sat = OutW'(wide);
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      out_inv <= sat;
    end
  end

endmodule
