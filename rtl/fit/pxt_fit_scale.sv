// Column and right-hand side scales of a solver system

module pxt_fit_scale
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                           clk,
    input  logic           [          3:0] at,
    input  pxt_fit_sys_t                   sys,
    input  pxt_fit_own_t                   own,
    input  logic           [  MaxIons-1:0] damp_ion,
    output logic                           zero0,
    output logic           [   AProdW-1:0] a_prod,
    output logic signed    [SolveMatW-1:0] hs      [10],
    output logic signed    [SolveVecW-1:0] bs      [ 4],
    output pxt_fit_shift_t [          3:0] base
);

  localparam int unsigned HW = SolveMatW;
  localparam int unsigned VW = SolveVecW;

  typedef pxt_fit_shift_t shift_t;
  typedef logic signed [HW-1:0] h_t;

  // Shift left by s (right when negative) and saturate to w bits. The range
  // is symmetric, so that the magnitude of a saturated step still fits.
  function automatic logic signed [79:0] shift_sat(input logic signed [79:0] v, input shift_t s,
                                                   input int unsigned w);
    logic signed [127:0] wide;
    logic signed [127:0] hi;
    logic signed [127:0] lo;
    hi   = (128'sd1 <<< (w - 1)) - 1;
    lo   = -hi;
    wide = 128'(v);
    if (s > 8'sd47) begin
      wide = (v > 0) ? hi : (v < 0) ? lo : '0;
    end else if (s >= 0) begin
      wide = wide <<< s;
    end else begin
      wide = wide >>> (-s);
    end
    if (wide > hi) wide = hi;
    if (wide < lo) wide = lo;
    return 80'(wide);
  endfunction

  // Column scales: diagonal of each column into [0.25, 1)
  h_t [3:0] diag;
  h_t [3:0] rhs;
  shift_t [3:0] t_q;
  logic damp_q;

  assign diag = {sys.hbb, sys.haa, sys.hyy, sys.hxx};
  assign rhs  = {sys.bb, sys.ba, sys.by, sys.bx};

  // Treat a window whose own shape energy (haa) is below 1/16 as singular.
  // Its shape sums in Q8.24 are then too coarse for the pivot test.
  localparam logic signed [AccW-1:0] ShapeMin = AccW'(1) <<< (ShapeFrac - 4);

  always_ff @(posedge clk) begin
    if (at[0]) begin
      zero0  <= (diag[0] <= 0) || (sys.haa < ShapeMin);
      damp_q <= damp_ion[own.ion];
      a_prod <= AProdW'(own.param.amp) * AProdW'(own.inv_sigma);
      for (int k = 0; k < 4; k++) begin
        if (diag[k] <= 0) begin
          t_q[k] <= '0;
        end else begin
          t_q[k] <= shift_t'((23 - int'(msb_index(64'(diag[k])))) >>> 1);
        end
      end
    end
  end

  // Scale the matrix, find the size of the right-hand side
  shift_t [3:0] bmsb_q;
  logic   [3:0] bzero_q;

  always_ff @(posedge clk) begin
    if (at[1]) begin
      hs[0] <= HW'(shift_sat(80'(sys.hxx), t_q[0] + t_q[0], HW));
      hs[1] <= HW'(shift_sat(80'(sys.hxy), t_q[1] + t_q[0], HW));
      hs[2] <= HW'(shift_sat(80'(sys.hyy), t_q[1] + t_q[1], HW));
      hs[3] <= HW'(shift_sat(80'(sys.hxa), t_q[2] + t_q[0], HW));
      hs[4] <= HW'(shift_sat(80'(sys.hya), t_q[2] + t_q[1], HW));
      hs[5] <= HW'(shift_sat(80'(sys.haa), t_q[2] + t_q[2], HW));
      hs[6] <= HW'(shift_sat(80'(sys.hxb), t_q[3] + t_q[0], HW));
      hs[7] <= HW'(shift_sat(80'(sys.hyb), t_q[3] + t_q[1], HW));
      hs[8] <= HW'(shift_sat(80'(sys.hab), t_q[3] + t_q[2], HW));
      hs[9] <= HW'(shift_sat(80'(sys.hbb), t_q[3] + t_q[3], HW));
      for (int k = 0; k < 4; k++) begin
        logic [HW-1:0] mag;
        mag = rhs[k][HW-1] ? HW'(-rhs[k]) : HW'(rhs[k]);
        bzero_q[k] <= rhs[k] == 0;
        bmsb_q[k]  <= shift_t'(msb_index(64'(mag))) + t_q[k];
      end
    end
  end

  // Scale the right-hand side so that its largest entry lies in [0.5, 1)
  shift_t e_now;
  shift_t e_q;
  shift_t [3:0] bshift_q;

  always_comb begin
    e_now = -shift_t'(64);
    for (int k = 0; k < 4; k++) begin
      if (!bzero_q[k] && bmsb_q[k] > e_now) begin
        e_now = bmsb_q[k];
      end
    end
    e_now = (bzero_q == 4'hf) ? shift_t'(0) : e_now - shift_t'(10);
  end

  always_ff @(posedge clk) begin
    if (at[2]) begin
      e_q <= e_now;
      for (int k = 0; k < 4; k++) begin
        bshift_q[k] <= shift_t'(13) + t_q[k] - e_now;
      end
    end
    // Damping halves every step by one more place of the shifts back, and
    // the width columns of a width round carry a factor 2^-k each
    if (at[3]) begin
      for (int k = 0; k < 4; k++) begin
        bs[k]   <= VW'(shift_sat(80'(rhs[k]), bshift_q[k], VW));
        base[k] <= t_q[k] + e_q - shift_t'(damp_q);
      end
      base[0] <= t_q[0] + e_q - shift_t'(damp_q) + shift_t'(own.shift_x);
      base[1] <= t_q[1] + e_q - shift_t'(damp_q) + shift_t'(own.shift_y);
    end
  end

endmodule
