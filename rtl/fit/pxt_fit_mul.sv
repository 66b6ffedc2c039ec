// Two-stage signed multiplier

module pxt_fit_mul #(
    parameter int unsigned AW    = 18,
    parameter int unsigned BW    = 18,
    parameter int unsigned Shift = 0,
    parameter int unsigned OutW  = 36
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [  AW-1:0] a,
    input  logic signed [  BW-1:0] b,
    output logic signed [OutW-1:0] p
);

  // Operands are cut into slices of at most 16 bits, so that the first stage
  // holds only 16x16 products and the second adds them up.
  localparam int unsigned SliceW = 16;
  localparam int unsigned NumA = (AW + SliceW - 1) / SliceW;
  localparam int unsigned NumB = (BW + SliceW - 1) / SliceW;
  localparam int unsigned PartW = 2 * SliceW + 2;
  localparam int unsigned FullW = AW + BW + 1;

  localparam int unsigned ShiftedW = FullW - Shift;

  typedef logic signed [FullW-1:0] full_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;

  localparam full_t Half = full_t'(Shift > 0) <<< (Shift > 0 ? Shift - 1 : 0);

  if (OutW > FullW) begin : g_bad_size
    $error("pxt_fit_mul: output wider than the product");
  end

  logic signed [NumA*SliceW-1:0] a_ext;
  logic signed [NumB*SliceW-1:0] b_ext;
  logic signed [PartW-1:0] part_q[NumA][NumB];
  logic negative_q;
  logic valid_q;
  full_t full;
  shifted_t shifted;
  logic signed [OutW-1:0] sat;

  assign a_ext = (NumA * SliceW)'(a);
  assign b_ext = (NumB * SliceW)'(b);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  // Sign of the product, for rounding ties away from zero
  always_ff @(posedge clk) begin
    if (in_valid) begin
      negative_q <= a[AW-1] ^ b[BW-1];
    end
  end

  // Slice products: the top slice of each operand is signed, the others not
  for (genvar i = 0; i < NumA; i++) begin : g_a
    for (genvar j = 0; j < NumB; j++) begin : g_b
      logic signed [SliceW:0] a_slice;
      logic signed [SliceW:0] b_slice;
      if (i == NumA - 1) begin : g_a_top
        assign a_slice = (SliceW + 1)'($signed(a_ext[i*SliceW+:SliceW]));
      end else begin : g_a_low
        assign a_slice = {1'b0, a_ext[i*SliceW+:SliceW]};
      end
      if (j == NumB - 1) begin : g_b_top
        assign b_slice = (SliceW + 1)'($signed(b_ext[j*SliceW+:SliceW]));
      end else begin : g_b_low
        assign b_slice = {1'b0, b_ext[j*SliceW+:SliceW]};
      end

      logic signed [PartW-1:0] product;

      assign product = a_slice * b_slice;

      always_ff @(posedge clk) begin
        if (in_valid) begin
          part_q[i][j] <= product;
        end
      end
    end
  end

  // Add the slice products and round to nearest, ties away from zero. A
  // negative product takes one less than half, so that opposite products
  // round to opposite values.
  localparam int unsigned SumRows = NumA * NumB + 1;

  logic [FullW-1:0] sum_row[SumRows];

  always_comb begin
    for (int i = 0; i < int'(NumA); i++) begin
      for (int j = 0; j < int'(NumB); j++) begin
        sum_row[i*NumB+j] = full_t'(part_q[i][j]) <<< (SliceW * (i + j));
      end
    end
    sum_row[SumRows-1] = Half - full_t'(negative_q && Shift > 0);
  end

  pxt_fit_sum #(
      .Width(FullW),
      .Rows (SumRows)
  ) u_sum (
      .rows(sum_row),
      .sum (full)
  );

  assign shifted = shifted_t'(full >>> Shift);

  // Saturate where the shifted product is wider than the output
  if (ShiftedW > OutW) begin : g_sat
    localparam shifted_t OutMax = shifted_t'({1'b0, {(OutW - 1) {1'b1}}});
    localparam shifted_t OutMin = -OutMax - shifted_t'(1);

    always_comb begin
      if (shifted > OutMax) begin
        sat = OutW'(OutMax);
      end else if (shifted < OutMin) begin
        sat = OutW'(OutMin);
      end else begin
        sat = OutW'(shifted);
      end
    end
  end else begin : g_fit
    assign sat = OutW'(shifted);
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      p <= sat;
    end
  end

endmodule
