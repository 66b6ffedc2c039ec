// Template matcher definitions

package pxt_match_pkg;

  import pxt_pkg::*;

  // Neighbourhood and search
  localparam int unsigned WinSize = 15;
  localparam int unsigned WinHalf = 7;
  localparam int unsigned WinRowW = 4;
  localparam int unsigned NumOffsets = 7;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned NumPlace = NumOffsets * NumOffsets;
  localparam int unsigned NumTaps = MaxTmplSize;
  localparam int unsigned TmplRamDepth = 2 * MaxSpecies * MaxTmplSize;
  localparam int unsigned TmplAddrW = 7;

  // Candidates in flight between window load and fit output
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned SeqW = 8;
  localparam int unsigned WinAddrW = SlotW + WinRowW;
  localparam int unsigned WinDepth = NumSlots * 16;

  // Placement sum widths
  localparam int unsigned NW = 7;
  localparam int unsigned SumW = 23;
  localparam int unsigned SqSumW = 37;
  localparam int unsigned CrossSumW = 38;
  localparam int unsigned NumW = 46;
  localparam int unsigned VarW = 44;

  // Stored neighbourhood pixel
  typedef struct packed {
    logic            valid;
    logic [PixW-1:0] pix;
  } pxt_match_pix_t;

  typedef pxt_match_pix_t [WinSize-1:0] pxt_match_row_t;

  // Per-species template geometry of the frame
  typedef struct packed {
    logic [TmplSizeW-1:0] size;
    logic [2:0]           half;
    logic [TmplSizeW-1:0] rows;
  } pxt_match_geom_t;

  typedef struct packed {
    logic [NW-1:0]               n;
    logic signed [SumW-1:0]      st;
    logic [SqSumW-1:0]           stt;
    logic signed [SumW-1:0]      sp;
    logic [SqSumW-1:0]           spp;
    logic signed [CrossSumW-1:0] stp;
  } pxt_match_sums_t;

  // Placement tag, carried beside the data
  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [SpeciesW-1:0] species;
    logic [OffsetW-1:0]  dy_idx;
    logic [OffsetW-1:0]  dx_idx;
    logic                species_last;
    logic                cand_last;
  } pxt_match_tag_t;

  // Candidate state kept per slot
  typedef struct packed {
    logic [XW-1:0]          x;
    logic [YW-1:0]          y;
    logic signed [PixW-1:0] background;
    logic [NumPlace-1:0]    eligible;
  } pxt_match_rec_t;

  typedef struct packed {
    logic [SlotW-1:0]         slot;
    logic                     accept;
    logic [SpeciesW-1:0]      species;
    pxt_scores_t              scores;
    logic signed [ScoreW-1:0] best_score;
    logic [ScoreW-1:0]        margin;
    logic [OffsetW-1:0]       dx_idx;
    logic [OffsetW-1:0]       dy_idx;
  } pxt_match_result_t;

  // Frame template geometry from the configured size
  function automatic pxt_match_geom_t match_geom(logic [TmplSizeW-1:0] size);
    pxt_match_geom_t geom;
    if (size >= TmplSizeW'(9)) begin
      geom.size = TmplSizeW'(9);
      geom.half = 3'd4;
      geom.rows = TmplSizeW'(9);
    end else if (size >= TmplSizeW'(7)) begin
      geom.size = TmplSizeW'(7);
      geom.half = 3'd3;
      geom.rows = TmplSizeW'(7);
    end else begin
      geom.size = TmplSizeW'(5);
      geom.half = 3'd2;
      geom.rows = TmplSizeW'(7);
    end
    return geom;
  endfunction

endpackage
