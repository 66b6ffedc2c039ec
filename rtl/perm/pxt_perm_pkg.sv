// Permutation search types

package pxt_perm_pkg;

  import pxt_pkg::*;

  localparam int unsigned NumLanes = 8;
  localparam int unsigned TermW = ScoreW - 1;
  localparam int unsigned HypGainW = 24;
  localparam int unsigned KindW = 3;
  localparam int unsigned StreakW = 4;

  // Hypothesis kinds
  typedef enum logic [KindW-1:0] {
    HypNone        = 3'd0,
    HypSwap        = 3'd1,
    HypDoubleSwap  = 3'd2,
    HypRotateLeft  = 3'd3,
    HypRotateRight = 3'd4,
    HypLoss        = 3'd5,
    HypExchange    = 3'd6,
    HypDoubleExch  = 3'd7
  } pxt_perm_kind_e;

  typedef struct packed {
    pxt_perm_kind_e     kind;
    logic [IonIdxW-1:0] a;
    logic [IonIdxW-1:0] b;
    logic [IonIdxW-1:0] c;
    logic [IonIdxW-1:0] d;
  } pxt_perm_code_t;

  // Clamped per-species terms of one site
  typedef logic [MaxSpecies-1:0][TermW-1:0] pxt_perm_row_t;

  // One scored hypothesis
  typedef struct packed {
    logic                    valid;
    logic                    eligible;
    logic signed [HypGainW-1:0] gain;
    pxt_perm_code_t          code;
  } pxt_perm_hyp_t;

  typedef pxt_perm_hyp_t [NumLanes-1:0] pxt_perm_lanes_t;

  // Confirmed entry of a site
  typedef struct packed {
    logic                conf;
    logic [SpeciesW-1:0] species;
  } pxt_perm_entry_t;

  // Acquisition state of a site
  typedef struct packed {
    logic [SpeciesW-1:0] species;
    logic [StreakW-1:0]  count;
  } pxt_perm_acq_t;

  // Confirmed order at the end of a frame, for order reports
  typedef struct packed {
    logic [IonCntW-1:0]                sites;
    pxt_perm_entry_t [MaxIons-1:0]     entry;
  } pxt_perm_snap_t;

  // Ranking order: higher gain first, then lower code. Eligibility takes no
  // part in the ranking.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hyp_before(pxt_perm_hyp_t x, pxt_perm_hyp_t y);
    if (!x.valid) return 1'b0;
    if (!y.valid) return 1'b1;
    if (x.gain != y.gain) return x.gain > y.gain;
    return x.code < y.code;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
