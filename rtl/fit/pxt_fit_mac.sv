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
  localparam int unsigned NumSlices = MacBW / SliceW;
  localparam int unsigned PartW = MacAW + SliceW + 1;
  localparam int unsigned FullW = MacAW + MacBW;
  localparam int unsigned Shift = 24;
  localparam int unsigned ProdW = FullW - Shift;

  if (NumSlices * SliceW != MacBW) begin : g_bad_slices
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

  // Form a product of three slices of b. A full 40x42 product does not fit
  // one cycle at the slow corner and synthesis does not retime, so the
  // slices are multiplied in the first stage and summed in the second.
  logic signed [PartW-1:0] part_q[NumSlices];
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (s == NumSlices - 1) begin
          part_q[s] <= PartW'(a * $signed(b[s*SliceW+:SliceW]));
        end else begin
          part_q[s] <= PartW'(a * $signed({1'b0, b[s*SliceW+:SliceW]}));
        end
      end
    end
  end

  // Sum the slices and round half up
  logic signed [FullW-1:0] full;
  logic signed [ProdW-1:0] prod_q;

  always_comb begin
    full = FullW'(1) <<< (Shift - 1);
    for (int s = 0; s < NumSlices; s++) begin
      full = full + (FullW'(part_q[s]) <<< (s * SliceW));
    end
  end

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
