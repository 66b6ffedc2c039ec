// Pipelined reciprocal

module pxt_recip #(
    parameter int unsigned W = 24
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic [W-1:0] in_mant,
    output logic         out_valid,
    output logic [W+1:0] out_recip
);

  // The input is a mantissa in [0.5, 1) (bit W-1 set), the output 1/m in
  // unsigned Q2.W. A 64-entry seed good to 7 bits and two Newton-Raphson
  // steps give W = 24 to within 2 units of the last place.
  localparam int unsigned SeedBits = 6;
  localparam int unsigned SeedFrac = 10;
  localparam int unsigned Stages = 11;
  localparam int unsigned YW = W + 2;

  typedef logic [SeedFrac:0] seed_t;

  function automatic seed_t seed_of(input int unsigned idx);
    longint unsigned den;
    den = 129 + 2 * longint'(idx);
    return seed_t'(((longint'(1) << (SeedFrac + 9)) + den) / (2 * den));
  endfunction

  seed_t seed_rom[2**SeedBits];
  for (genvar i = 0; i < 2 ** SeedBits; i++) begin : g_seed
    assign seed_rom[i] = seed_of(i);
  end

  if (W < SeedBits + 2) begin : g_bad_width
    $error("pxt_recip: W must be at least %0d", SeedBits + 2);
  end

  logic [Stages-1:0] valid_q;
  logic [W-1:0] mant_q[6];
  logic [YW-1:0] y0_q;
  logic [YW-1:0] y_q[2];
  logic [YW-1:0] prod_q[2];
  logic [YW-1:0] corr_q[2];
  logic [YW-1:0] y_hold_q[2][3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  // Carry the mantissa along the steps
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_q[0] <= in_mant;
    end
    for (int s = 1; s < 6; s++) begin
      if (valid_q[s-1]) begin
        mant_q[s] <= mant_q[s-1];
      end
    end
  end

  // Look up the seed
  always_ff @(posedge clk) begin
    if (in_valid) begin
      y0_q <= YW'(seed_rom[in_mant[W-2-:SeedBits]]) << (W - SeedFrac);
    end
  end

  // Two steps y' = y * (2 - m * y), each of five stages: the four partial
  // products of m * y, their sum, 2 - p, the four partial products of y * c,
  // their sum. No partial product is wider than 13x13.
  localparam int unsigned HalfM = W / 2;
  localparam int unsigned HalfY = YW / 2;
  localparam int unsigned PartW = HalfY + HalfY + 2;

  for (genvar k = 0; k < 2; k++) begin : g_step
    localparam int unsigned Base = 1 + 5 * k;
    logic [YW-1:0] y_in;
    logic [W-1:0] m_in;
    logic [3:0][PartW-1:0] my_part_q;
    logic [3:0][PartW-1:0] yc_part_q;
    logic [W+YW:0] my_sum;
    logic [2*YW:0] yc_sum;

    assign y_in = (k == 0) ? y0_q : y_q[0];
    assign m_in = (k == 0) ? mant_q[0] : mant_q[5];

    always_ff @(posedge clk) begin
      if (valid_q[Base-1]) begin
        my_part_q[0]   <= PartW'(m_in[HalfM-1:0]) * PartW'(y_in[HalfY-1:0]);
        my_part_q[1]   <= PartW'(m_in[HalfM-1:0]) * PartW'(y_in[YW-1:HalfY]);
        my_part_q[2]   <= PartW'(m_in[W-1:HalfM]) * PartW'(y_in[HalfY-1:0]);
        my_part_q[3]   <= PartW'(m_in[W-1:HalfM]) * PartW'(y_in[YW-1:HalfY]);
        y_hold_q[k][0] <= y_in;
      end
    end

    assign my_sum = (W + YW + 1)'(my_part_q[0]) + ((W + YW + 1)'(my_part_q[1]) << HalfY) +
        ((W + YW + 1)'(my_part_q[2]) << HalfM) + ((W + YW + 1)'(my_part_q[3]) << (HalfM + HalfY));

    always_ff @(posedge clk) begin
      if (valid_q[Base]) begin
        prod_q[k] <= YW'(my_sum >> W);
        y_hold_q[k][1] <= y_hold_q[k][0];
      end
    end

    // Correction 2 - m * y
    always_ff @(posedge clk) begin
      if (valid_q[Base+1]) begin
        corr_q[k] <= (YW'(2) << W) - prod_q[k];
        y_hold_q[k][2] <= y_hold_q[k][1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[Base+2]) begin
        yc_part_q[0] <= PartW'(y_hold_q[k][2][HalfY-1:0]) * PartW'(corr_q[k][HalfY-1:0]);
        yc_part_q[1] <= PartW'(y_hold_q[k][2][HalfY-1:0]) * PartW'(corr_q[k][YW-1:HalfY]);
        yc_part_q[2] <= PartW'(y_hold_q[k][2][YW-1:HalfY]) * PartW'(corr_q[k][HalfY-1:0]);
        yc_part_q[3] <= PartW'(y_hold_q[k][2][YW-1:HalfY]) * PartW'(corr_q[k][YW-1:HalfY]);
      end
    end

    assign yc_sum = (2 * YW + 1)'(yc_part_q[0]) + ((2 * YW + 1)'(yc_part_q[1]) << HalfY) +
        ((2 * YW + 1)'(yc_part_q[2]) << HalfY) + ((2 * YW + 1)'(yc_part_q[3]) << (2 * HalfY));

    always_ff @(posedge clk) begin
      if (valid_q[Base+3]) begin
        y_q[k] <= YW'(yc_sum >> W);
      end
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_recip = y_q[1];

endmodule
