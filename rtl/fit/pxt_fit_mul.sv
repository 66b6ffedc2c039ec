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
  // holds only 16x16 products; the second adds them up.
  localparam int unsigned SliceW = 16;
  localparam int unsigned NumA = (AW + SliceW - 1) / SliceW;
  localparam int unsigned NumB = (BW + SliceW - 1) / SliceW;
  localparam int unsigned PartW = 2 * SliceW + 2;
  localparam int unsigned FullW = AW + BW + 1;
  localparam int HeadW = int'(FullW) - int'(Shift) - int'(OutW) + 1;

  if (OutW > FullW) begin : g_bad_size
    $error("pxt_fit_mul: output wider than the product");
  end

  logic signed [NumA*SliceW-1:0] a_ext;
  logic signed [NumB*SliceW-1:0] b_ext;
  logic signed [PartW-1:0] part[NumA][NumB];
  logic valid_q;
  logic signed [FullW-1:0] full;
  logic signed [FullW-Shift-1:0] shifted;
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

  // Partial products: the top slice of each operand is signed, the others not
  for (genvar i = 0; i < NumA; i++) begin : g_a
    for (genvar j = 0; j < NumB; j++) begin : g_b
      logic signed [ SliceW:0] a_slice;
      logic signed [ SliceW:0] b_slice;
      logic signed [PartW-1:0] part_q;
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

      // Rows of the slice product. The sign bit of b weighs -2^SliceW, so its
      // row is inverted and the one that completes the negation is added.
      logic [PartW-1:0] row[SliceW+2];
      logic [PartW-1:0] a_wide;
      logic [PartW-1:0] product;

      assign a_wide = PartW'(a_slice);

      always_comb begin
        for (int r = 0; r < SliceW; r++) begin
          row[r] = b_slice[r] ? (a_wide << r) : '0;
        end
        row[SliceW]   = b_slice[SliceW] ? ~(a_wide << SliceW) : '0;
        row[SliceW+1] = PartW'(b_slice[SliceW]);
      end

      pxt_fit_sum #(
          .Width(PartW),
          .Rows (SliceW + 2)
      ) u_product (
          .rows(row),
          .sum (product)
      );

      always_ff @(posedge clk) begin
        if (in_valid) begin
          part_q <= product;
        end
      end

      assign part[i][j] = part_q;
    end
  end

  // Sum and round half up
  localparam int unsigned SumRows = NumA * NumB + (Shift > 0 ? 1 : 0);

  logic [FullW-1:0] sum_row[SumRows];

  always_comb begin
    for (int i = 0; i < NumA; i++) begin
      for (int j = 0; j < NumB; j++) begin
        sum_row[i*NumB+j] = FullW'(part[i][j]) <<< (SliceW * (i + j));
      end
    end
    if (Shift > 0) begin
      sum_row[SumRows-1] = FullW'(1) <<< (Shift > 0 ? Shift - 1 : 0);
    end
  end

  pxt_fit_sum #(
      .Width(FullW),
      .Rows (SumRows)
  ) u_sum (
      .rows(sum_row),
      .sum (full)
  );

  assign shifted = (FullW - Shift)'(full >>> Shift);

  // Saturate where the bits from the output's sign up are not all equal
  if (HeadW > 1) begin : g_sat
    logic [HeadW-1:0] head;
    logic over;

    assign head = shifted[FullW-Shift-1:OutW-1];
    assign over = !((&head) || !(|head));

    always_comb begin
      for (int k = 0; k < OutW; k++) begin
        if (!over) begin
          sat[k] = shifted[k];
        end else if (k == OutW - 1) begin
          sat[k] = head[HeadW-1];
        end else begin
          sat[k] = !head[HeadW-1];
        end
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
