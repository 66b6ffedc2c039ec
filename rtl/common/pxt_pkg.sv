// Pyroxenite-ICT shared definitions

package pxt_pkg;

  // Frame geometry
  localparam int unsigned MaxWidth = 512;
  localparam int unsigned MaxHeight = 128;
  localparam int unsigned XW = 9;
  localparam int unsigned YW = 7;
  localparam int unsigned WidthW = 10;
  localparam int unsigned HeightW = 8;
  localparam int unsigned OriginW = 16;

  // Pixels and calibration
  localparam int unsigned PixW = 16;
  localparam logic [PixW-1:0] PixSatHigh = 16'h7fff;
  localparam logic [PixW-1:0] PixSatLow = 16'h8000;
  localparam int unsigned GainW = 16;

  // Frame store
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankW = 1;
  localparam int unsigned SegPixels = 32;
  localparam int unsigned SegWords = 16;
  localparam int unsigned WordPixels = 2;
  localparam int unsigned SegAddrW = 5;
  localparam int unsigned ReadXW = 11;
  localparam int unsigned ReadYW = 9;

  // Ions, candidates, species
  localparam int unsigned MaxIons = 64;
  localparam int unsigned IonIdxW = 6;
  localparam int unsigned IonCntW = 7;
  localparam int unsigned MaxCands = 128;
  localparam int unsigned CandIdxW = 7;
  localparam int unsigned CandCntW = 8;
  localparam int unsigned MaxSpecies = 4;
  localparam int unsigned SpeciesW = 2;
  localparam int unsigned SpeciesCntW = 3;
  localparam int unsigned TmplSizeW = 4;
  localparam int unsigned PsfWidthW = 8;
  localparam int unsigned FitIterW = 3;

  // Numeric formats
  localparam int unsigned FrameNumW = 32;
  localparam int unsigned PosW = 18;
  localparam int unsigned PosFracW = 8;
  localparam int unsigned TrackPosW = 20;
  localparam int unsigned VelW = 16;
  localparam int unsigned ScoreW = 16;
  localparam int unsigned PeakW = 24;
  localparam int unsigned CostW = 16;
  localparam logic [CostW-1:0] CostForbidden = 16'hffff;
  localparam int unsigned DpCostW = 24;
  localparam int unsigned GainQW = 8;
  localparam int unsigned TapW = 8;
  localparam int unsigned BoxW = 4;
  localparam int unsigned CoastW = 8;

  // State discriminator
  localparam int unsigned StateCountW = 20;
  localparam int unsigned StateBandW = 16;
  localparam int unsigned StateWeightW = 8;
  localparam int unsigned StateRateW = 4;
  localparam int unsigned ApertureW = 4;
  localparam int unsigned MaxAperture = 9;
  localparam int unsigned StateRecCountW = 14;
  localparam int unsigned StateTracksPerEvent = 10;
  localparam int unsigned StateMaxEvents = 7;
  localparam int unsigned StateBeatsW = 3;

  // Micromotion estimator: values in signed Q5.9 px^2, baseline and width
  // threshold in unsigned Q4.12 px^2, alarm limit in unsigned Q6.9 px^2
  localparam int unsigned MotionRoundsW = 2;
  localparam int unsigned MaxMotionRounds = 2;
  localparam int unsigned MotionW = 14;
  localparam int unsigned MotionFrac = 9;
  localparam int unsigned MotionBaseW = 16;
  localparam int unsigned MotionBaseFrac = 12;
  localparam int unsigned MotionConvW = 16;
  localparam int unsigned MotionRateW = 3;
  localparam int unsigned MotionLimitW = 15;
  localparam int unsigned MotionCountW = 8;

  // Rotating-frame tracking: angles are binary, 2^24 a turn, the centre is
  // in unsigned Q16.8 sensor coordinates, sine and cosine in signed Q1.18
  localparam int unsigned AngleW = 24;
  localparam int unsigned CenterW = 24;
  localparam int unsigned TrigW = 20;
  localparam int unsigned TrigFrac = 18;
  localparam int unsigned RotGainW = 8;
  localparam int unsigned RotLimitW = 23;
  localparam int unsigned RotResidualW = 16;
  localparam int unsigned RotCoastW = 4;
  localparam int unsigned RotKW = 8;
  localparam int unsigned RotRecResidualW = 24;

  // Bus widths
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiStrbW = 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ResDataW = 64;

  // Host ring
  localparam int unsigned SlotStrideBytes = 2048;
  localparam int unsigned SlotIdxW = 16;
  localparam int unsigned RecHeaderWords = 4;
  localparam int unsigned RecEntryWords = 2;
  localparam int unsigned RecMotionWords = 1;
  localparam int unsigned RecRotWords = 2;
  localparam int unsigned MaxBurstBeats = 16;

  // Counters
  localparam int unsigned CountW = 32;

  typedef enum logic [1:0] {
    ModeLinear = 2'd0,
    Mode2d     = 2'd1,
    ModeRotate = 2'd2
  } pxt_mode_e;

  // Configuration captured from the shadow set at a frame boundary
  typedef struct packed {
    pxt_mode_e                           mode;
    logic [IonCntW-1:0]                  ion_count;
    logic [SpeciesCntW-1:0]              species_count;
    logic [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size;
    logic [MaxSpecies-1:0][PsfWidthW-1:0] psf_width;
    logic [FitIterW-1:0]                 fit_iters;
    logic [OriginW-1:0]                  win_x0;
    logic [OriginW-1:0]                  win_y0;
    logic [WidthW-1:0]                   win_width;
    logic [HeightW-1:0]                  win_height;
    logic                                tmpl_set;
    logic [CenterW-1:0]                  rot_center_x;
    logic [CenterW-1:0]                  rot_center_y;
    logic signed [AngleW-1:0]            rot_step;
  } pxt_cfg_t;

  // Live discriminator parameters, one field per species
  typedef struct packed {
    logic [MaxSpecies-1:0]                          enable;
    logic [MaxSpecies-1:0][ApertureW-1:0]           aperture;
    logic [MaxSpecies-1:0][StateWeightW-1:0]        weight;
    logic [MaxSpecies-1:0][StateRateW-1:0]          rate;
    logic [MaxSpecies-1:0][StateCountW-1:0]         dark;
    logic [MaxSpecies-1:0][StateCountW-1:0]         bright;
    logic [MaxSpecies-1:0][StateBandW-1:0]          band_low;
    logic [MaxSpecies-1:0][StateBandW-1:0]          band_high;
  } pxt_state_live_t;

  // Live micromotion parameters
  typedef struct packed {
    logic [MotionRoundsW-1:0]                       rounds;
    logic [MaxSpecies-1:0]                          enable;
    logic [MaxSpecies-1:0][MotionBaseW-1:0]         base;
    logic [MotionConvW-1:0]                         converge;
    logic [MaxSpecies-1:0][MotionRateW-1:0]         rate;
    logic [MaxSpecies-1:0][MotionLimitW-1:0]        limit;
  } pxt_motion_live_t;

  // Live rotating-mode parameters
  typedef struct packed {
    logic [RotGainW-1:0]                            gain;
    logic [IonCntW-1:0]                             min_tracks;
    logic [RotLimitW-1:0]                           limit;
    logic [RotResidualW-1:0]                        residual;
    logic [RotCoastW-1:0]                           coast;
  } pxt_rot_live_t;

  // Live parameters, sampled by each unit when it starts a frame. The
  // rotation and motion fields lead, so that the fields below keep their
  // bit offsets.
  typedef struct packed {
    pxt_rot_live_t                      rot;
    pxt_motion_live_t                   motion;
    logic                               cal_enable;
    logic [PixW-1:0]                    cal_offset;
    logic [GainW-1:0]                   cal_gain;
    logic [BoxW-1:0]                    box_width;
    logic [3:0][TapW-1:0]               gauss_tap;
    logic signed [PeakW-1:0]            det_threshold;
    logic [ScoreW-1:0]                  match_threshold;
    logic [GainQW-1:0]                  track_alpha;
    logic [GainQW-1:0]                  track_beta;
    logic [MaxSpecies-1:0][CoastW-1:0]  coast_limit;
    logic [CostW-1:0]                   skip_site_cost;
    logic [CostW-1:0]                   skip_ion_cost;
    logic [ScoreW-1:0]                  acquire_margin;
    logic [3:0]                         acquire_frames;
    logic [ScoreW-1:0]                  reorder_margin;
    logic [3:0]                         reorder_frames;
    logic [15:0]                        converge_threshold;
    pxt_state_live_t                    state;
  } pxt_live_t;

  // Frame status bits, also the record header status field
  typedef struct packed {
    logic reserved;
    logic tracks_cleared;
    logic ion_overflow;
    logic cand_overflow;
    logic cal_error;
    logic aborted;
  } pxt_frame_status_t;

  // Frame context, made by ingest at an accepted start of frame
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic [BankW-1:0]     bank;
    pxt_cfg_t             cfg;
    pxt_frame_status_t    status;
  } pxt_frame_ctx_t;

  // Ingest to frame store, one pixel a beat
  typedef struct packed {
    logic            sof;
    logic            eol;
    logic            eof;
    logic [XW-1:0]   x;
    logic [YW-1:0]   y;
    logic [PixW-1:0] data;
  } pxt_pix_wr_t;

  // Frame store reads
  typedef struct packed {
    logic [BankW-1:0]          bank;
    logic signed [ReadYW-1:0]  row;
    logic signed [ReadXW-1:0]  x;
  } pxt_seg_req_t;

  typedef struct packed {
    logic                               aborted;
    logic [SegPixels-1:0]               pix_valid;
    logic [SegPixels-1:0][PixW-1:0]     pix;
  } pxt_seg_resp_t;

  // Per-bank state seen by readers
  typedef struct packed {
    logic               busy;
    logic               complete;
    logic               aborted;
    logic               cal_error;
    logic [HeightW-1:0] rows;
  } pxt_bank_state_t;

  // Stream beats between frame units
  typedef enum logic [1:0] {
    BeatSof  = 2'd0,
    BeatItem = 2'd1,
    BeatEof  = 2'd2
  } pxt_beat_e;

  typedef struct packed {
    logic [XW-1:0]             x;
    logic [YW-1:0]             y;
    logic signed [PeakW-1:0]   peak;
    logic signed [PixW-1:0]    background;
  } pxt_cand_t;

  typedef struct packed {
    pxt_beat_e      kind;
    pxt_frame_ctx_t ctx;
    pxt_cand_t      cand;
  } pxt_cand_beat_t;

  // Per-species template scores of one ion
  typedef logic [MaxSpecies-1:0][ScoreW-1:0] pxt_scores_t;

  // Template table access, registers to matcher
  localparam int unsigned MaxTmplSize = 9;
  localparam int unsigned TmplRowW = 4;
  localparam int unsigned TmplCoefW = 16;

  typedef struct packed {
    logic                 write;
    logic                 set;
    logic [SpeciesW-1:0]  species;
    logic [TmplRowW-1:0]  row;
    logic [TmplRowW-1:0]  col;
    logic [TmplCoefW-1:0] data;
  } pxt_tmpl_req_t;

  // Fit windows, matcher to fitter: per ion, one beat a window row
  typedef struct packed {
    logic [SpeciesW-1:0]      species;
    pxt_scores_t              scores;
    logic signed [ScoreW-1:0] best_score;
    logic [ScoreW-1:0]        margin;
    logic [XW-1:0]            x;
    logic [YW-1:0]            y;
    logic signed [PixW-1:0]   amplitude;
    logic signed [PixW-1:0]   background;
  } pxt_fit_ion_t;

  typedef struct packed {
    logic [TmplRowW-1:0]                  row;
    logic                                 last;
    logic [MaxTmplSize-1:0]               valid;
    logic [MaxTmplSize-1:0][PixW-1:0]     pix;
  } pxt_fit_row_t;

  typedef struct packed {
    pxt_beat_e      kind;
    pxt_frame_ctx_t ctx;
    pxt_fit_ion_t   ion;
    pxt_fit_row_t   row;
  } pxt_fit_beat_t;

  typedef struct packed {
    logic unfitted;
    logic converged;
    logic clipped;
    logic reserved;
  } pxt_ion_flags_t;

  // Micromotion estimate of one ion
  typedef struct packed {
    logic estimated;
    logic converged;
    logic clipped;
    logic singular;
    logic saturated;
  } pxt_motion_flags_t;

  typedef struct packed {
    logic signed [MotionW-1:0] vx;
    logic signed [MotionW-1:0] vy;
    pxt_motion_flags_t         flags;
  } pxt_motion_est_t;

  typedef struct packed {
    logic [PosW-1:0]         x;
    logic [PosW-1:0]         y;
    logic [SpeciesW-1:0]     species;
    logic signed [ScoreW-1:0] best_score;
    logic [ScoreW-1:0]       margin;
    pxt_scores_t             scores;
    pxt_ion_flags_t          flags;
    pxt_motion_est_t         motion;
  } pxt_ion_t;

  typedef struct packed {
    pxt_beat_e      kind;
    pxt_frame_ctx_t ctx;
    pxt_ion_t       ion;
  } pxt_ion_beat_t;

  // Track table to assignment engine
  typedef struct packed {
    logic                   linear;
    logic [IonCntW-1:0]     sites;
    logic [IonCntW-1:0]     ions;
    logic [CostW-1:0]       skip_site_cost;
    logic [CostW-1:0]       skip_ion_cost;
  } pxt_assign_job_t;

  typedef struct packed {
    logic [IonIdxW-1:0]              site;
    logic [MaxIons-1:0][CostW-1:0]   cost;
  } pxt_cost_row_t;

  typedef struct packed {
    logic [IonIdxW-1:0] site;
    logic               matched;
    logic [IonIdxW-1:0] ion;
    logic               last;
  } pxt_match_t;

  // Per-site scores for the permutation search
  typedef struct packed {
    logic [IonIdxW-1:0] site;
    logic               present;
    logic [SpeciesW-1:0] species;
    pxt_scores_t        scores;
    logic               last;
  } pxt_site_score_t;

  // Track table to permutation search, one job a frame
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    pxt_mode_e            mode;
    logic                 clear;
    logic [IonCntW-1:0]   sites;
    logic [ScoreW-1:0]    acquire_margin;
    logic [3:0]           acquire_frames;
    logic [ScoreW-1:0]    reorder_margin;
    logic [3:0]           reorder_frames;
  } pxt_perm_job_t;

  // Track table to permutation search, one beat a site
  typedef struct packed {
    logic [IonIdxW-1:0]  site;
    logic [IonIdxW-1:0]  origin;
    logic                fresh;
    logic                present;
    logic [SpeciesW-1:0] species;
    logic [ScoreW-1:0]   margin;
    pxt_scores_t         scores;
    logic                last;
  } pxt_perm_site_t;

  // Permutation search to track table: record words and per-site confirmed order
  typedef struct packed {
    logic [AxiDataW-1:0]                   word2;
    logic [AxiDataW-1:0]                   word3;
    logic [MaxIons-1:0]                    conf;
    logic [MaxIons-1:0][SpeciesW-1:0]      species;
  } pxt_perm_answer_t;

  // Track table to state discriminator, one job per tracked frame
  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    pxt_mode_e            mode;
    logic [IonCntW-1:0]   ion_count;
    logic [OriginW-1:0]   win_x0;
    logic [OriginW-1:0]   win_y0;
    logic [IonCntW-1:0]   sites;
    logic                 cleared;
    logic                 clear_next;
  } pxt_state_job_t;

  // Track table to state discriminator, one beat per held site
  typedef struct packed {
    logic [IonIdxW-1:0]          site;
    logic [IonIdxW-1:0]          origin;
    logic                        fresh;
    logic [SpeciesW-1:0]         species;
    logic                        confirmed;
    logic [SpeciesW-1:0]         conf_species;
    logic signed [TrackPosW-1:0] pred_x;
    logic signed [TrackPosW-1:0] pred_y;
    logic                        last;
  } pxt_state_site_t;

  // State fields of one record entry
  typedef struct packed {
    logic signed [StateRecCountW-1:0] count;
    logic                             bright;
    logic                             discriminated;
    logic                             clipped;
    logic                             saturated;
  } pxt_state_fields_t;

  // Motion section word of one record entry
  typedef struct packed {
    logic [1:0]                reserved;
    logic                      alarm;
    pxt_motion_flags_t         flags;
    logic signed [MotionW-1:0] frame_vy;
    logic signed [MotionW-1:0] frame_vx;
    logic signed [MotionW-1:0] avg_vy;
    logic signed [MotionW-1:0] avg_vx;
  } pxt_motion_word_t;

  // Status bits of the second rotation word
  typedef struct packed {
    logic locked;
    logic acquired;
    logic lost;
    logic rejected;
    logic coasted;
    logic accepted;
  } pxt_rot_status_t;

  // Rotation words of a record, zero outside rotating mode
  typedef struct packed {
    logic                        reserved;
    logic [IonCntW-1:0]          used;
    logic [RotKW-1:0]            k;
    logic signed [AngleW-1:0]    omega;
    logic [AngleW-1:0]           theta;
  } pxt_rot_word0_t;

  typedef struct packed {
    logic [9:0]                  reserved;
    pxt_rot_status_t             status;
    logic [RotRecResidualW-1:0]  residual;
    logic signed [AngleW-1:0]    delta;
  } pxt_rot_word1_t;

  // Record words, track table to result writer
  typedef struct packed {
    logic [FrameNumW-1:0]       frame_num;
    logic [AxiDataW-1:0]        data;
    logic                       header;
    logic                       last;
  } pxt_rec_word_t;

  // Events on the result stream
  typedef enum logic [3:0] {
    EvFrameDone     = 4'd0,
    EvOrderAcquired = 4'd1,
    EvReorder       = 4'd2,
    EvIonLost       = 4'd3,
    EvError         = 4'd4,
    EvOrderReport   = 4'd5,
    EvStateReport   = 4'd6,
    EvMotion        = 4'd7,
    EvRotation      = 4'd8
  } pxt_event_e;

  // Rotation event payload bits
  localparam int unsigned EvRotLocked = 0;
  localparam int unsigned EvRotLost = 1;

  localparam int unsigned EvMergeW = 4;
  localparam int unsigned EvPayloadW = 24;

  typedef struct packed {
    pxt_event_e              kind;
    logic [EvMergeW-1:0]     merged;
    logic [EvPayloadW-1:0]   payload;
    logic [FrameNumW-1:0]    frame_num;
  } pxt_event_t;

  // State report series, offered to the event queue in one cycle
  typedef struct packed {
    logic [FrameNumW-1:0]                        frame_num;
    logic [StateBeatsW-1:0]                      beats;
    logic [StateMaxEvents-1:0][EvPayloadW-1:0]   payload;
  } pxt_state_report_t;

  // Error event payload codes
  typedef enum logic [3:0] {
    ErrShortLine    = 4'd0,
    ErrLongLine     = 4'd1,
    ErrMissingStart = 4'd2,
    ErrSofMidLine   = 4'd3,
    ErrLineCount    = 4'd4,
    ErrWrite        = 4'd5,
    ErrCal          = 4'd6
  } pxt_err_e;

  localparam int unsigned NumAbortCauses = 5;

  // Counter increments from the units
  typedef struct packed {
    logic                      rot_coasted;
    logic                      rot_rejected;
    logic                      rot_lost;
    logic                      frame_seen;
    logic                      frame_accepted;
    logic [NumAbortCauses-1:0] abort_cause;
    logic                      flagged_pixel;
    logic                      cal_error;
    logic                      cand_overflow;
    logic                      ion_overflow;
    logic                      record_written;
    logic                      record_overflow;
    logic                      write_error;
    logic                      event_dropped;
    logic                      ion_lost;
    logic                      reorder;
    logic                      order_acquired;
    logic                      state_dropped;
  } pxt_count_inc_t;

  // Interrupt status bit positions
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqMalformed = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqWriteError = 3;
  localparam int unsigned IrqIonLost = 4;
  localparam int unsigned IrqReorder = 5;
  localparam int unsigned IrqOrderAcquired = 6;
  localparam int unsigned IrqCalError = 7;
  localparam int unsigned IrqCandOverflow = 8;
  localparam int unsigned IrqTemplateRefused = 9;
  localparam int unsigned IrqEventDropped = 10;
  localparam int unsigned NumIrq = 11;

endpackage
