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

  // Subtract as c + ~prod + 1
  localparam int unsigned HeadW = ProdW - OutW + 2;

  logic [ProdW:0] diff_row[3];
  logic [HeadW-1:0] head;
  logic over;
  logic signed [OutW-1:0] sat;

  assign diff_row[0] = (ProdW + 1)'(c_d);
  assign diff_row[1] = ~((ProdW + 1)'(prod));
  assign diff_row[2] = (ProdW + 1)'(1);

  pxt_fit_sum #(
      .Width(ProdW + 1),
      .Rows (3)
  ) u_diff (
      .rows(diff_row),
      .sum (diff)
  );

  // Saturate where the bits from the output's sign up are not all equal
  assign head = diff[ProdW:OutW-1];
  assign over = !((&head) || !(|head));

  always_comb begin
    for (int k = 0; k < OutW; k++) begin
      if (!over) begin
        sat[k] = diff[k];
      end else if (k == OutW - 1) begin
        sat[k] = head[HeadW-1];
      end else begin
        sat[k] = !head[HeadW-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      out <= sat;
    end
  end

endmodule
