// State discriminator definitions

package pxt_state_pkg;

  import pxt_pkg::*;

  // Level pipeline input, one discriminated track
  typedef struct packed {
    logic signed [StateCountW-1:0] count;
    logic signed [StateCountW-1:0] dark;
    logic signed [StateCountW-1:0] bright;
    logic [StateWeightW-1:0]       weight;
    logic [StateRateW-1:0]         rate;
    logic [StateBandW-1:0]         band_low;
    logic [StateBandW-1:0]         band_high;
    logic                          hold;
  } pxt_state_level_in_t;

  // Level pipeline output
  typedef struct packed {
    logic                          bright_state;
    logic signed [StateCountW-1:0] dark;
    logic signed [StateCountW-1:0] bright;
  } pxt_state_level_out_t;

  // Cycles from level_in_valid to level_out_valid
  localparam int unsigned LevelLatency = 7;

  // Aperture geometry
  localparam int unsigned CentreW = 13;
  localparam int unsigned ShiftW = OriginW + 1;
  localparam int unsigned SpanW = 19;
  localparam int unsigned HalfW = 3;
  localparam int unsigned SumW = 24;
  localparam int unsigned RowSumW = 20;

  // Track and table indexes
  localparam int unsigned TrackW = IonIdxW;
  localparam int unsigned TableDepth = MaxIons;
  localparam int unsigned LevelDepth = 2 * MaxIons;
  localparam int unsigned LevelAddrW = IonIdxW + 1;

  // Request tags in flight, and track descriptors ahead of the requests
  localparam int unsigned TagDepth = 8;
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);

  // Level key: confirmed bit and species for discrimination
  typedef struct packed {
    logic                confirmed;
    logic [SpeciesW-1:0] species;
  } pxt_state_key_t;

  // One track of the bound job
  typedef struct packed {
    logic signed [CentreW-1:0] cx;
    logic signed [CentreW-1:0] cy;
    pxt_state_key_t            key;
  } pxt_state_track_t;

  // Levels of one track
  typedef struct packed {
    logic signed [StateCountW-1:0] dark;
    logic signed [StateCountW-1:0] bright;
    pxt_state_key_t                key;
  } pxt_state_levels_t;

  // Aperture sum of one track
  typedef struct packed {
    logic signed [StateCountW-1:0] count;
    logic                          clipped;
    logic                          saturated;
  } pxt_state_sum_t;

  // Read requests of one track
  typedef struct packed {
    logic [TrackW-1:0]        track;
    logic signed [ReadXW-1:0] x;
    logic                     lane;
    logic [HalfW-1:0]         half;
    logic [HeightW-1:0]       row_first;
    logic [HeightW-1:0]       row_last;
    logic                     clipped;
    logic                     empty;
  } pxt_state_desc_t;

  // Tag of one segment request
  typedef struct packed {
    logic [TrackW-1:0] track;
    logic              lane;
    logic [HalfW-1:0]  half;
    logic              first;
    logic              last;
    logic              clipped;
    logic              empty;
  } pxt_state_tag_t;

  // Frame parameters, fixed from the frame's start to its end
  typedef struct packed {
    logic [FrameNumW-1:0]     frame_num;
    logic [BankW-1:0]         bank;
    logic [WidthW-1:0]        width;
    logic [HeightW-1:0]       height;
    logic signed [ShiftW-1:0] shift_x;
    logic signed [ShiftW-1:0] shift_y;
    logic [IonCntW-1:0]       tracks;
    logic                     stale;
    pxt_state_live_t          live;
  } pxt_state_frame_t;

  // Context queue entry
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic [BankW-1:0]     bank;
    pxt_mode_e            mode;
    logic [IonCntW-1:0]   ion_count;
    logic [OriginW-1:0]   win_x0;
    logic [OriginW-1:0]   win_y0;
    logic [WidthW-1:0]    win_width;
    logic [HeightW-1:0]   win_height;
    pxt_state_live_t      live;
  } pxt_state_ctx_t;

  // Record bits of the state fields in entry word 0
  localparam int unsigned RecCountLsb = 18;
  localparam int unsigned RecFlagsLsb = 50;

  // Report events of a series holding the given tracks
  function automatic logic [StateBeatsW-1:0] report_beats(logic [IonCntW-1:0] tracks);
    logic [StateBeatsW-1:0] beats;
    beats = StateBeatsW'(1);
    for (int unsigned r = 1; r < StateMaxEvents; r++) begin
      if (tracks > IonCntW'(r * StateTracksPerEvent)) begin
        beats = StateBeatsW'(r + 1);
      end
    end
    return beats;
  endfunction

endpackage
