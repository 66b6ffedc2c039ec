// Track table types

package pxt_track_pkg;

  import pxt_pkg::*;

  localparam int unsigned NumLanes = 8;
  localparam int unsigned LaneW = 3;
  localparam int unsigned GroupW = 3;
  localparam int unsigned DiffW = TrackPosW + 1;
  localparam int unsigned SquareW = 2 * DiffW;
  localparam int unsigned GainProdW = DiffW + GainQW + 1;
  localparam logic [CostW-1:0] CostClip = 16'hfffe;
  localparam int unsigned MeanShift = 7;
  localparam int unsigned MeanW = MotionW + MeanShift;
  localparam int unsigned MotionSumW = MotionW + 1;

  // Rotating mode: a turn of a Q.8 vector is Q.26 before rounding, the fine
  // prediction Q.16, the lab offset exact in Q.8
  localparam int unsigned TurnCoarseW = 27;
  localparam int unsigned QFineW = 30;
  localparam int unsigned QFineFrac = 16;
  localparam int unsigned RotOffsetW = CenterW + 2;
  localparam int unsigned RotSumW = 56;
  localparam int unsigned RotQ2W = 64;
  localparam int unsigned RotM2W = 46;
  localparam int unsigned RotMagW = 56;
  localparam int unsigned RotResW = 42;
  localparam int unsigned RotRejectW = 4;

  // A turn keeps the length of a vector, and a position vector is shorter
  // than 2^(TrackPosW - 1/2) units of Q.8, so every fine vector is shorter
  // than 2^QMagW in Q.16. The turn and the sums check their widths against
  // this bound for MaxIons sites.
  localparam int unsigned QMagW = TrackPosW - PosFracW + QFineFrac;

  typedef enum logic [1:0] {
    KindCoast = 2'd0,
    KindMatch = 2'd1,
    KindNew   = 2'd2
  } pxt_track_kind_e;

  typedef struct packed {
    logic signed [TrackPosW-1:0] x;
    logic signed [TrackPosW-1:0] y;
  } pxt_track_pos_t;

  // Micromotion average of a track: means in signed Q5.16
  typedef struct packed {
    logic signed [MeanW-1:0]  mean_x;
    logic signed [MeanW-1:0]  mean_y;
    logic [MotionCountW-1:0] count;
    logic                    alarm;
  } pxt_track_motion_t;

  typedef struct packed {
    logic signed [VelW-1:0] vel_x;
    logic signed [VelW-1:0] vel_y;
    logic [CoastW-1:0]      coast;
    logic [SpeciesW-1:0]    species;
    pxt_track_kind_e        kind;
    logic [IonIdxW-1:0]     ion;
    logic [IonIdxW-1:0]     origin;
    pxt_track_motion_t      motion;
  } pxt_track_state_t;

  // One vector for the shared turn pipeline. A turn back uses -angle.
  typedef struct packed {
    logic                          back;
    logic signed [TrigW-1:0]       sin;
    logic signed [TrigW-1:0]       cos;
    logic signed [TrackPosW-1:0]   x;
    logic signed [TrackPosW-1:0]   y;
    logic signed [RotOffsetW-1:0]  off_x;
    logic signed [RotOffsetW-1:0]  off_y;
  } pxt_track_turn_in_t;

  // Turned vector: coarse is round8(t) + offset, fine is round16(t)
  typedef struct packed {
    logic signed [TurnCoarseW-1:0] coarse_x;
    logic signed [TurnCoarseW-1:0] coarse_y;
    logic signed [QFineW-1:0]      fine_x;
    logic signed [QFineW-1:0]      fine_y;
  } pxt_track_turn_out_t;

  // Exact sums of the angle estimate
  typedef struct packed {
    logic [IonCntW-1:0]        n;
    logic signed [RotSumW-1:0] sx;
    logic signed [RotSumW-1:0] sd;
    logic [RotQ2W-1:0]         q2;
    logic [RotM2W-1:0]         m2;
  } pxt_track_rot_sums_t;

  // Vectors of the rotating-mode turn passes
  typedef enum logic [2:0] {
    PassPredict = 3'd0,
    PassSum     = 3'd1,
    PassBack    = 3'd2,
    PassLab     = 3'd3,
    PassNext    = 3'd4
  } pxt_track_pass_e;

  // Sorted ion: position and arrival index
  typedef struct packed {
    logic [PosW-1:0]    x;
    logic [PosW-1:0]    y;
    logic [IonIdxW-1:0] arrival;
  } pxt_track_ion_t;

  // Ion fields that the record takes, by arrival index
  typedef struct packed {
    logic [SpeciesW-1:0] species;
    logic [ScoreW-1:0]   best_score;
    logic [ScoreW-1:0]   margin;
    logic                unfitted;
    logic                converged;
    logic                clipped;
    pxt_motion_est_t     motion;
  } pxt_track_attr_t;

  // Micromotion parameters of a frame, per species
  typedef struct packed {
    logic [MaxSpecies-1:0]                   on;
    logic [MaxSpecies-1:0][MotionRateW-1:0]  rate;
    logic [MaxSpecies-1:0][MotionLimitW-1:0] limit;
  } pxt_track_motion_live_t;

  // Header fields of a frame's record
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    pxt_mode_e            mode;
    logic [IonCntW-1:0]   ion_count;
    logic [IonCntW-1:0]   held;
    logic [IonCntW-1:0]   kept;
    pxt_frame_status_t    status;
    logic [IonCntW-1:0]   matched;
    logic [DpCostW-1:0]   total;
    logic [WidthW-1:0]    win_width;
    logic [HeightW-1:0]   win_height;
  } pxt_track_head_t;

  function automatic logic signed [TrackPosW-1:0] sat_pos(logic signed [TrackPosW+1:0] value);
    if (value > (TrackPosW + 2)'(signed'({1'b0, {(TrackPosW - 1) {1'b1}}}))) begin
      return {1'b0, {(TrackPosW - 1) {1'b1}}};
    end
    if (value < (TrackPosW + 2)'(signed'({1'b1, {(TrackPosW - 1) {1'b0}}}))) begin
      return {1'b1, {(TrackPosW - 1) {1'b0}}};
    end
    return value[TrackPosW-1:0];
  endfunction

  function automatic logic signed [VelW-1:0] sat_vel(logic signed [TrackPosW+1:0] value);
    if (value > (TrackPosW + 2)'(signed'({1'b0, {(VelW - 1) {1'b1}}}))) begin
      return {1'b0, {(VelW - 1) {1'b1}}};
    end
    if (value < (TrackPosW + 2)'(signed'({1'b1, {(VelW - 1) {1'b0}}}))) begin
      return {1'b1, {(VelW - 1) {1'b0}}};
    end
    return value[VelW-1:0];
  endfunction

  // Predict one axis: sat20(pos + vel)
  function automatic logic signed [TrackPosW-1:0] predict(logic signed [TrackPosW-1:0] pos,
                                                          logic signed [VelW-1:0] vel);
    return sat_pos((TrackPosW + 2)'(pos) + (TrackPosW + 2)'(vel));
  endfunction

endpackage
