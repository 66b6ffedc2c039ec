// Multiply and subtract: c - a * b

module pxt_fit_msub #(
    parameter int unsigned AW    = 32,
    parameter int unsigned BW    = 32,
    parameter int unsigned OutW  = 32,
    parameter int unsigned Shift = 24
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [  AW-1:0] a,
    input  logic signed [  BW-1:0] b,
    input  logic signed [OutW-1:0] c,
    output logic signed [OutW-1:0] out
);

  localparam int unsigned ProdW = OutW + 2;
  localparam logic signed [ProdW:0] MaxOut = $signed((ProdW + 1)'({1'b0, {(OutW - 1) {1'b1}}}));
  localparam logic signed [ProdW:0] MinOut = -MaxOut - 1;

  logic prod_valid_q;
  logic prod_valid;
  logic signed [ProdW-1:0] prod;
  logic signed [OutW-1:0] c_d;
  logic signed [ProdW:0] diff;

  pxt_fit_mul #(
      .AW   (AW),
      .BW   (BW),
      .Shift(Shift),
      .OutW (ProdW)
  ) u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .a       (a),
      .b       (b),
      .p       (prod)
  );

  pxt_fit_delay #(
      .Width(OutW),
      .Depth(2)
  ) u_c_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_data (c),
      .out_data(c_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_valid   <= 1'b0;
    end else begin
      prod_valid_q <= in_valid;
      prod_valid   <= prod_valid_q;
    end
  end

  // Subtract and saturate
  assign diff = (ProdW + 1)'(c_d) - (ProdW + 1)'(prod);

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      if (diff > MaxOut) begin
        out <= {1'b0, {(OutW - 1) {1'b1}}};
      end else if (diff < MinOut) begin
        out <= {1'b1, {(OutW - 1) {1'b0}}};
      end else begin
        out <= OutW'(diff);
      end
    end
  end

endmodule
