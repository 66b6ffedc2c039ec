// Detector definitions

package pxt_det_pkg;

  import pxt_pkg::*;

  // Datapath widths
  localparam int unsigned ColSumW = 20;
  localparam int unsigned BoxSumW = 24;
  localparam int unsigned RecipW = 13;
  localparam int unsigned ProductW = BoxSumW + RecipW + 1;
  localparam int unsigned HorizW = 19;
  localparam int unsigned RadiusW = 3;

  // Element stream
  localparam int unsigned PairW = 8;
  localparam int unsigned PairCntW = PairW + 1;
  localparam int unsigned MaxPairs = MaxWidth / WordPixels;
  localparam int unsigned RowTagW = 9;
  localparam int unsigned SegIdxW = 4;
  localparam int unsigned HSlots = 6;
  localparam int unsigned HSlotW = 3;

  // Rows of the vertical Gaussian on each side of its centre row
  localparam int unsigned GaussRadius = 3;

  // Row roles of the three segments read for each pair
  localparam logic [1:0] RoleEnter = 2'd0;
  localparam logic [1:0] RoleCentre = 2'd1;
  localparam logic [1:0] RoleLeave = 2'd2;

  // Two triples of segments (entering, centre, leaving rows) are buffered
  localparam int unsigned BufTriples = 2;
  localparam int unsigned BufSegs = BufTriples * 3;
  localparam int unsigned BufCntW = 4;

  // Passes of a short row are spread out so that no line buffer address is
  // read again before its last write has landed.
  localparam int unsigned MinPassCycles = 6;

  // Enough filler elements to push a frame's last pair through all windows
  localparam int unsigned PadElems = 8;

  // Horizontal windows, in pairs
  localparam int unsigned BoxPairs = 9;
  localparam int unsigned GaussPairs = 5;
  localparam int unsigned NmsPairs = 3;

  // Window element of the even pixel of the centre pair
  localparam int unsigned BoxCentre = BoxPairs - 1;
  localparam int unsigned GaussCentre = GaussPairs - 1;

  typedef enum logic [1:0] {
    PassPrologue = 2'd0,
    PassMain     = 2'd1,
    PassGauss    = 2'd2,
    PassPad      = 2'd3
  } pxt_det_pass_e;

  // Tag carried by every pair through the datapath
  typedef struct packed {
    pxt_det_pass_e             kind;
    logic                      init;
    logic                      sub;
    logic signed [RowTagW-1:0] y;
    logic [HSlotW-1:0]         slot;
    logic [PairW-1:0]          m;
    logic                      last;
  } pxt_det_tag_t;

  // Frame parameters, fixed while a frame runs
  typedef struct packed {
    logic [WidthW-1:0]       width;
    logic [HeightW-1:0]      height;
    logic [RadiusW-1:0]      radius;
    logic [RecipW-1:0]       recip;
    logic [3:0][TapW-1:0]    tap;
    logic signed [PeakW-1:0] threshold;
  } pxt_det_params_t;

  // Map the box width register to a radius
  function automatic logic [RadiusW-1:0] box_radius(input logic [BoxW-1:0] box_width);
    logic [RadiusW-1:0] half;
    half = box_width[BoxW-1:1];
    if (box_width < BoxW'(3)) begin
      return RadiusW'(1);
    end
    if (box_width[0]) begin
      return half;
    end
    return half - RadiusW'(1);
  endfunction

  // Reciprocal of the box area, round(65536 / B^2)
  function automatic logic [RecipW-1:0] box_recip(input logic [RadiusW-1:0] radius);
    case (radius)
      3'd1:    return RecipW'(7282);
      3'd2:    return RecipW'(2621);
      3'd3:    return RecipW'(1337);
      3'd4:    return RecipW'(809);
      3'd5:    return RecipW'(542);
      3'd6:    return RecipW'(388);
      default: return RecipW'(291);
    endcase
  endfunction

endpackage
