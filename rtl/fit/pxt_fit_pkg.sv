// Fitter definitions

package pxt_fit_pkg;

  import pxt_pkg::*;

  // Windows and tables
  localparam int unsigned WinRowsHalf = MaxIons * MaxTmplSize;
  localparam int unsigned WinAddrW = $clog2(WinRowsHalf);
  localparam int unsigned RowWordW = MaxTmplSize * (PixW + 1);
  localparam int unsigned NumSets = 4;
  localparam int unsigned SetW = 2;

  // Neighbour lanes. Four sets of eight passes fill the 32 words of a
  // register-file macro exactly.
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneW = 3;
  localparam int unsigned NbrCntW = IonIdxW;
  localparam int unsigned MaxPasses = (MaxIons - 1 + Lanes - 1) / Lanes;
  localparam int unsigned PassW = 3;
  localparam int unsigned PassCntW = PassW + 1;
  localparam int unsigned StoreDepth = NumSets * MaxPasses;
  localparam int unsigned StoreAddrW = SetW + PassW;

  // Parameter formats: position signed Q11.14, amplitude unsigned Q13.6,
  // background signed Q12.6
  localparam int unsigned FitPosW = 25;
  localparam int unsigned FitPosFrac = 14;
  localparam int unsigned AmpW = 19;
  localparam int unsigned BgW = 18;
  localparam logic [AmpW-1:0] AmpMin = 19'd64;
  localparam logic [AmpW-1:0] AmpMax = {AmpW{1'b1}};
  localparam int unsigned InvSigW = 18;
  localparam int unsigned InvFrac = 16;
  localparam logic [InvSigW-1:0] InvOne = InvSigW'(1 << InvFrac);

  // Round fitted positions to the output's Q10.8. The half is a signed int
  // so that the rounding sum stays signed and >>> keeps the sign.
  localparam int unsigned OutPosShift = FitPosFrac - PosFracW;
  localparam int OutPosHalf = 1 << (OutPosShift - 1);

  // Squared widths of the width rounds, unsigned Q9.14 px^2, and for each
  // one a ratio r = 2^k / s in [1.9, 3.8], unsigned Q2.16, with its shift k
  localparam int unsigned VarW = 23;
  localparam int unsigned VarFrac = 14;
  localparam int unsigned RatioW = 18;
  localparam int unsigned RatioFrac = 16;
  localparam int unsigned VarShiftW = 5;

  // Programmed PSF width, unsigned Q4.4
  localparam int unsigned PsfWidthFrac = 4;

  // Stages of the reciprocal square root (pxt_fit_rsqrt), which the width
  // table's pending updates follow
  localparam int unsigned RsqrtStages = 5;

  // Width-round update: step clip C = 2 px^2, band from sigma^2 / 2 to
  // sigma^2 + 5/2 px^2, and full steps (set WidthDamp to halve them as the
  // position rounds do)
  localparam logic [VarW-1:0] WidthStepClip = VarW'(2 << VarFrac);
  localparam int unsigned WidthBandLowShift = 1;
  localparam logic [VarW-1:0] WidthBandHigh = VarW'(5 << (VarFrac - 1));
  localparam bit WidthDamp = 1'b0;

  // Separable factors: g and its products, 17 fraction bits
  localparam int unsigned GW = 18;
  localparam int unsigned GFrac = 17;
  localparam int unsigned UW = 19;
  localparam int unsigned UFrac = 14;

  // Pixel-domain values in Q15.8
  localparam int unsigned ValW = 24;
  localparam int unsigned ValFrac = 8;

  // Normal equations: shape sums Q8.24, residual sums Q20.11
  localparam int unsigned AccW = 32;
  localparam int unsigned ShapeFrac = 24;
  localparam int unsigned ResFrac = 11;

  // Solver: matrix and L, solution, pivot reciprocals, a = A / sigma and
  // its reciprocal, and the shared multiply units
  localparam int unsigned SolveMatW = 32;
  localparam int unsigned SolveVecW = 40;
  localparam int unsigned SolveInvW = 42;
  localparam int unsigned AProdW = AmpW + InvSigW + 2;
  localparam int unsigned ARecipW = 26;
  localparam int unsigned MacAW = 40;
  localparam int unsigned MacBW = 42;
  localparam int unsigned MacOutW = 56;

  typedef enum logic [2:0] {
    MacMul32,
    MacMul40,
    MacSub32,
    MacSub40,
    MacRaw
  } pxt_fit_mac_op_e;

  typedef logic signed [7:0] pxt_fit_shift_t;

  // Index of the highest set bit, 0 for none
  function automatic logic [5:0] msb_index(input logic [63:0] v);
    logic [5:0] m;
    m = '0;
    for (int i = 0; i < 64; i++) begin
      if (v[i]) m = 6'(i);
    end
    return m;
  endfunction

  typedef struct packed {
    logic signed [FitPosW-1:0] x;
    logic signed [FitPosW-1:0] y;
    logic [AmpW-1:0]           amp;
    logic signed [BgW-1:0]     bg;
  } pxt_fit_param_t;

  // Width-round factor w = t r, which takes the place of u
  localparam int unsigned WFacW = 24;

  typedef struct packed {
    logic [GW-1:0]      g;
    logic signed [GW:0] gu;
    logic signed [GW:0] g2;
    logic signed [GW:0] g2u;
    logic signed [GW:0] g2u2;
  } pxt_fit_factor_t;

  // Neighbour store: amplitude times column factor, unsigned Q13.10, and the
  // row position, unsigned Q7.14 (positions are clamped to the window), with
  // the inverse width along y
  localparam int unsigned AgxW = 23;
  localparam int unsigned AgxFrac = 10;
  localparam int unsigned StoreYW = YW + FitPosFrac;

  typedef logic [AgxW-1:0] pxt_fit_agx_t;

  typedef struct packed {
    logic [InvSigW-1:0] inv_y;
    logic [StoreYW-1:0] y;
  } pxt_fit_lane_par_t;

  // Squared width of one axis with its inverse and ratio
  typedef struct packed {
    logic [VarW-1:0]             square;
    logic [InvSigW-1:0]          inv;
    logic [RatioW-1:0]           ratio;
    logic signed [VarShiftW-1:0] shift;
  } pxt_fit_axis_t;

  typedef struct packed {
    pxt_fit_axis_t x;
    pxt_fit_axis_t y;
  } pxt_fit_width_t;

  typedef struct packed {
    logic [SpeciesW-1:0]      species;
    pxt_scores_t              scores;
    logic signed [ScoreW-1:0] best_score;
    logic [ScoreW-1:0]        margin;
  } pxt_fit_info_t;

  // Normal equations of one ion, in the order x, y, amplitude, background
  typedef struct packed {
    logic signed [AccW-1:0] hxx;
    logic signed [AccW-1:0] hxy;
    logic signed [AccW-1:0] hyy;
    logic signed [AccW-1:0] hxa;
    logic signed [AccW-1:0] hya;
    logic signed [AccW-1:0] hxb;
    logic signed [AccW-1:0] hyb;
    logic signed [AccW-1:0] haa;
    logic signed [AccW-1:0] hab;
    logic signed [AccW-1:0] hbb;
    logic signed [AccW-1:0] bx;
    logic signed [AccW-1:0] by;
    logic signed [AccW-1:0] ba;
    logic signed [AccW-1:0] bb;
  } pxt_fit_sys_t;

  // Own parameters that travel with a system to the update. A width round
  // carries the squared widths in x and y.
  typedef struct packed {
    logic [IonIdxW-1:0]          ion;
    pxt_fit_param_t              param;
    logic [InvSigW-1:0]          inv_sigma;
    logic signed [VarShiftW-1:0] shift_x;
    logic signed [VarShiftW-1:0] shift_y;
  } pxt_fit_own_t;

endpackage
