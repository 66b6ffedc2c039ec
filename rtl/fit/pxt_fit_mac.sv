// Shared multiply, round and subtract

module pxt_fit_mac
  import pxt_fit_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed     [  MacAW-1:0] a,
    input  logic signed     [  MacBW-1:0] b,
    input  pxt_fit_mac_op_e               op,
    input  logic signed     [  MacAW-1:0] c,
    output logic signed     [MacOutW-1:0] out
);

  localparam int unsigned SliceW = 14;
  localparam int unsigned NumA = (MacAW + SliceW - 1) / SliceW;
  localparam int unsigned NumB = MacBW / SliceW;
  localparam int unsigned PartW = 2 * SliceW + 2;
  localparam int unsigned FullW = MacAW + MacBW;
  localparam int unsigned SumRows = NumA * NumB + 1;
  localparam int unsigned Shift = 24;
  localparam int unsigned ProdW = FullW - Shift;

  if (NumB * SliceW != MacBW) begin : g_bad_slices
    $error("pxt_fit_mac: MacBW must be a multiple of %0d", SliceW);
  end

  // Saturate a product or difference to a narrower signed width
  function automatic logic signed [ProdW:0] sat_to(input logic signed [ProdW:0] value,
                                                   input int unsigned width);
    logic signed [ProdW:0] hi;
    hi = (ProdW + 1)'((64'sd1 <<< (width - 1)) - 1);
    if (value > hi) return hi;
    if (value < -hi - 1) return -hi - 1;
    return value;
  endfunction

  // Register the operands, which the caller selects a cycle ahead of the
  // product. The select and the slice products then take a cycle each.
  logic go_q;
  logic signed [MacAW-1:0] a_q;
  logic signed [MacBW-1:0] b_q;
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q    <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      go_q    <= in_valid;
      valid_q <= go_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_q <= a;
      b_q <= b;
    end
  end

  // Multiply slices of a and b. A full 40x42 product does not fit one cycle
  // at the slow corner and synthesis does not retime, so the slice products
  // are formed in the first stage and summed in the second. Slicing a as well
  // as b keeps each product short even where synthesis builds it for area.
  // The top slice of each operand is signed, the others not.
  logic signed [NumA*SliceW-1:0] a_ext;
  logic signed [PartW-1:0] part_q[NumA][NumB];

  assign a_ext = (NumA * SliceW)'(a_q);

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
        assign b_slice = (SliceW + 1)'($signed(b_q[j*SliceW+:SliceW]));
      end else begin : g_b_low
        assign b_slice = {1'b0, b_q[j*SliceW+:SliceW]};
      end

      always_ff @(posedge clk) begin
        if (go_q) begin
          part_q[i][j] <= a_slice * b_slice;
        end
      end
    end
  end

  // Sum the slice products and round half up
  logic [FullW-1:0] sum_row[SumRows];
  logic signed [FullW-1:0] full;
  logic signed [ProdW-1:0] prod_q;

  always_comb begin
    for (int i = 0; i < int'(NumA); i++) begin
      for (int j = 0; j < int'(NumB); j++) begin
        sum_row[i*NumB+j] = FullW'(part_q[i][j]) <<< (SliceW * (i + j));
      end
    end
    sum_row[SumRows-1] = FullW'(1) << (Shift - 1);
  end

  pxt_fit_sum #(
      .Width(FullW),
      .Rows (SumRows)
  ) u_sum (
      .rows(sum_row),
      .sum (full)
  );

  always_ff @(posedge clk) begin
    if (valid_q) begin
      prod_q <= ProdW'(full >>> Shift);
    end
  end

  // Saturate, or subtract from c and saturate
  logic signed [ProdW:0] prod;

  assign prod = (ProdW + 1)'(prod_q);

  always_comb begin
    case (op)
      MacMul32: out = MacOutW'(sat_to(prod, 32));
      MacMul40: out = MacOutW'(sat_to(prod, 40));
      MacSub32: out = MacOutW'(sat_to((ProdW + 1)'(c) - sat_to(prod, 34), 32));
      MacSub40: out = MacOutW'(sat_to((ProdW + 1)'(c) - sat_to(prod, 42), 40));
      default:  out = MacOutW'(prod);
    endcase
  end

endmodule
