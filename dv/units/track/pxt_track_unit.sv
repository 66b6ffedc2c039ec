// Track table and assignment engine, unit testbench top

module pxt_track_unit
  import pxt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             beat_valid,
    output logic                             beat_ready,
    input  logic [           1:0]            beat_kind,
    input  logic [ FrameNumW-1:0]            beat_frame_num,
    input  logic [           1:0]            beat_mode,
    input  logic [   IonCntW-1:0]            beat_ion_count,
    input  logic [    WidthW-1:0]            beat_win_width,
    input  logic [   HeightW-1:0]            beat_win_height,
    input  logic [   OriginW-1:0]            beat_win_x0,
    input  logic [   OriginW-1:0]            beat_win_y0,
    input  logic [           5:0]            beat_status,
    input  logic [   CenterW-1:0]            beat_rot_center_x,
    input  logic [   CenterW-1:0]            beat_rot_center_y,
    input  logic [    AngleW-1:0]            beat_rot_step,
    input  logic [      PosW-1:0]            beat_x,
    input  logic [      PosW-1:0]            beat_y,
    input  logic [  SpeciesW-1:0]            beat_species,
    input  logic [    ScoreW-1:0]            beat_best_score,
    input  logic [    ScoreW-1:0]            beat_margin,
    input  logic [           3:0]            beat_flags,
    input  logic [   MotionW-1:0]            beat_vx,
    input  logic [   MotionW-1:0]            beat_vy,
    input  logic [           4:0]            beat_est,
    input  logic [    GainQW-1:0]            live_alpha,
    input  logic [    GainQW-1:0]            live_beta,
    input  logic [MaxSpecies-1:0][CoastW-1:0] live_coast_limit,
    input  logic [     CostW-1:0]            live_skip_site,
    input  logic [     CostW-1:0]            live_skip_ion,
    input  logic [   MaxIons-1:0][CostW-1:0] gate,
    input  logic [MotionRoundsW-1:0]         live_motion_rounds,
    input  logic [MaxSpecies-1:0]            live_motion_enable,
    input  logic [MaxSpecies-1:0][MotionRateW-1:0] live_motion_rate,
    input  logic [MaxSpecies-1:0][MotionLimitW-1:0] live_motion_limit,
    input  logic [  RotGainW-1:0]            live_rot_gain,
    input  logic [   IonCntW-1:0]            live_rot_min,
    input  logic [ RotLimitW-1:0]            live_rot_limit,
    input  logic [RotResidualW-1:0]          live_rot_residual,
    input  logic [ RotCoastW-1:0]            live_rot_coast,
    input  logic                             site_ready,
    output logic                             perm_job_valid,
    output logic [ FrameNumW-1:0]            perm_job_frame_num,
    output logic                             perm_job_clear,
    output logic [           1:0]            perm_job_mode,
    output logic [   IonCntW-1:0]            perm_job_sites,
    output logic                             perm_site_valid,
    output logic [   IonIdxW-1:0]            perm_site_site,
    output logic [   IonIdxW-1:0]            perm_site_origin,
    output logic                             perm_site_fresh,
    output logic                             perm_site_present,
    output logic [  SpeciesW-1:0]            perm_site_species,
    output logic                             perm_site_last,
    output logic                             perm_answer_valid,
    output logic                             perm_answer_ready,
    input  logic [  AxiDataW-1:0]            answer_word2,
    input  logic [  AxiDataW-1:0]            answer_word3,
    input  logic [   MaxIons-1:0]            answer_conf,
    input  logic [   MaxIons-1:0][SpeciesW-1:0] answer_species,
    output logic                             job_valid,
    input  logic                             job_ready,
    output logic [ FrameNumW-1:0]            job_frame_num,
    output logic [           1:0]            job_mode,
    output logic [   IonCntW-1:0]            job_ion_count,
    output logic [   OriginW-1:0]            job_win_x0,
    output logic [   OriginW-1:0]            job_win_y0,
    output logic [   IonCntW-1:0]            job_sites,
    output logic                             job_cleared,
    output logic                             job_clear_next,
    output logic                             state_site_valid,
    input  logic                             state_site_ready,
    output logic [   IonIdxW-1:0]            state_site_site,
    output logic [   IonIdxW-1:0]            state_site_origin,
    output logic                             state_site_fresh,
    output logic [  SpeciesW-1:0]            state_site_species,
    output logic                             state_site_confirmed,
    output logic [  SpeciesW-1:0]            state_site_conf_species,
    output logic [ TrackPosW-1:0]            state_site_pred_x,
    output logic [ TrackPosW-1:0]            state_site_pred_y,
    output logic                             state_site_last,
    output logic                             rec_valid,
    input  logic                             rec_ready,
    output logic [ FrameNumW-1:0]            rec_frame_num,
    output logic [  AxiDataW-1:0]            rec_data,
    output logic                             rec_header,
    output logic                             rec_last,
    output logic                             event_valid,
    output logic [           3:0]            event_kind,
    output logic [  EvMergeW-1:0]            event_merged,
    output logic [EvPayloadW-1:0]            event_payload,
    output logic [ FrameNumW-1:0]            event_frame_num,
    output logic                             count_ion_lost,
    output logic                             count_rot_coasted,
    output logic                             count_rot_rejected,
    output logic                             count_rot_lost,
    output logic [    AngleW-1:0]            rot_angle,
    output logic [    AngleW-1:0]            rot_rate
);

  pxt_ion_beat_t   beat;
  pxt_live_t       live;
  pxt_rec_word_t   rec;
  pxt_event_t      event_beat;
  pxt_state_job_t  state_job;
  pxt_state_site_t state_site;
  logic            assign_job_valid;
  logic            assign_job_ready;
  pxt_assign_job_t assign_job;
  logic            cost_valid;
  logic            cost_ready;
  pxt_cost_row_t   cost;
  logic            match_valid;
  logic            match_ready;
  pxt_match_t      match;

  // Test-bench stand-in for the permutation search. It takes every job, takes
  // a site beat whenever site_ready is high and owes one answer from the last
  // site beat (or from a job without sites) until the track table takes it.
  // The answer's words and confirmed order are driven by the test, which sets
  // them before the frame's start beat and keeps them until its record.
  logic             stub_job_valid;
  pxt_perm_job_t    stub_job;
  logic             stub_site_valid;
  pxt_perm_site_t   stub_site;
  logic             stub_answer_valid;
  logic             stub_answer_ready;
  pxt_perm_answer_t stub_answer;
  logic             stub_answer_owed;
  logic             stub_answer_taken;
  logic             stub_answer_en;

  always_comb begin
    beat                    = '0;
    beat.kind               = pxt_beat_e'(beat_kind);
    beat.ctx.frame_num      = beat_frame_num;
    beat.ctx.cfg.mode       = pxt_mode_e'(beat_mode);
    beat.ctx.cfg.ion_count  = beat_ion_count;
    beat.ctx.cfg.win_width  = beat_win_width;
    beat.ctx.cfg.win_height = beat_win_height;
    beat.ctx.cfg.win_x0     = beat_win_x0;
    beat.ctx.cfg.win_y0     = beat_win_y0;
    beat.ctx.status         = beat_status;
    beat.ctx.cfg.rot_center_x = beat_rot_center_x;
    beat.ctx.cfg.rot_center_y = beat_rot_center_y;
    beat.ctx.cfg.rot_step   = beat_rot_step;
    beat.ion.x              = beat_x;
    beat.ion.y              = beat_y;
    beat.ion.species        = beat_species;
    beat.ion.best_score     = beat_best_score;
    beat.ion.margin         = beat_margin;
    beat.ion.flags          = beat_flags;
    beat.ion.motion.vx      = beat_vx;
    beat.ion.motion.vy      = beat_vy;
    beat.ion.motion.flags   = beat_est;
    live                    = '0;
    live.track_alpha        = live_alpha;
    live.track_beta         = live_beta;
    live.coast_limit        = live_coast_limit;
    live.skip_site_cost     = live_skip_site;
    live.skip_ion_cost      = live_skip_ion;
    live.motion.rounds      = live_motion_rounds;
    live.motion.enable      = live_motion_enable;
    live.motion.rate        = live_motion_rate;
    live.motion.limit       = live_motion_limit;
    live.rot.gain           = live_rot_gain;
    live.rot.min_tracks     = live_rot_min;
    live.rot.limit          = live_rot_limit;
    live.rot.residual       = live_rot_residual;
    live.rot.coast          = live_rot_coast;
  end

  // Owe the answer after the last site beat
  assign stub_answer_owed  = (stub_job_valid && (stub_job.sites == '0))
                           || (stub_site_valid && site_ready && stub_site.last);
  assign stub_answer_taken = stub_answer_valid && stub_answer_ready;
  assign stub_answer_en    = stub_answer_owed || stub_answer_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stub_answer_valid <= 1'b0;
    end else if (stub_answer_en) begin
      stub_answer_valid <= stub_answer_owed;
    end
  end

  // Assemble the answer from the test's words
  always_comb begin
    stub_answer         = '0;
    stub_answer.word2   = answer_word2;
    stub_answer.word3   = answer_word3;
    stub_answer.conf    = answer_conf;
    stub_answer.species = answer_species;
  end

  pxt_track u_track (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .fit_track_valid         (beat_valid),
      .fit_track_ready         (beat_ready),
      .fit_track_beat          (beat),
      .regs_track_live         (live),
      .regs_track_gate         (gate),
      .track_assign_job_valid  (assign_job_valid),
      .track_assign_job_ready  (assign_job_ready),
      .track_assign_job        (assign_job),
      .track_assign_cost_valid (cost_valid),
      .track_assign_cost_ready (cost_ready),
      .track_assign_cost       (cost),
      .assign_track_match_valid(match_valid),
      .assign_track_match_ready(match_ready),
      .assign_track_match      (match),
      .track_state_job_valid   (job_valid),
      .track_state_job_ready   (job_ready),
      .track_state_job         (state_job),
      .track_state_site_valid  (state_site_valid),
      .track_state_site_ready  (state_site_ready),
      .track_state_site        (state_site),
      .track_result_rec_valid  (rec_valid),
      .track_result_rec_ready  (rec_ready),
      .track_result_rec        (rec),
      .track_result_event_valid(event_valid),
      .track_result_event      (event_beat),
      .track_count_ion_lost    (count_ion_lost),
      .track_count_ion_overflow(),
      .track_count_rot_coasted (count_rot_coasted),
      .track_count_rot_rejected(count_rot_rejected),
      .track_count_rot_lost    (count_rot_lost),
      .track_regs_rot_angle    (rot_angle),
      .track_regs_rot_rate     (rot_rate),
      .track_perm_job_valid    (stub_job_valid),
      .track_perm_job_ready    (1'b1),
      .track_perm_job          (stub_job),
      .track_perm_site_valid   (stub_site_valid),
      .track_perm_site_ready   (site_ready),
      .track_perm_site         (stub_site),
      .perm_track_answer_valid (stub_answer_valid),
      .perm_track_answer_ready (stub_answer_ready),
      .perm_track_answer       (stub_answer)
  );

  pxt_assign u_assign (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_assign_job_valid  (assign_job_valid),
      .track_assign_job_ready  (assign_job_ready),
      .track_assign_job        (assign_job),
      .track_assign_cost_valid (cost_valid),
      .track_assign_cost_ready (cost_ready),
      .track_assign_cost       (cost),
      .assign_track_match_valid(match_valid),
      .assign_track_match_ready(match_ready),
      .assign_track_match      (match)
  );

  assign rec_frame_num   = rec.frame_num;
  assign rec_data        = rec.data;
  assign rec_header      = rec.header;
  assign rec_last        = rec.last;
  assign event_kind      = event_beat.kind;
  assign event_merged    = event_beat.merged;
  assign event_payload   = event_beat.payload;
  assign event_frame_num = event_beat.frame_num;

  assign job_frame_num           = state_job.frame_num;
  assign job_mode                = state_job.mode;
  assign job_ion_count           = state_job.ion_count;
  assign job_win_x0              = state_job.win_x0;
  assign job_win_y0              = state_job.win_y0;
  assign job_sites               = state_job.sites;
  assign job_cleared             = state_job.cleared;
  assign job_clear_next          = state_job.clear_next;
  assign state_site_site         = state_site.site;
  assign state_site_origin       = state_site.origin;
  assign state_site_fresh        = state_site.fresh;
  assign state_site_species      = state_site.species;
  assign state_site_confirmed    = state_site.confirmed;
  assign state_site_conf_species = state_site.conf_species;
  assign state_site_pred_x       = state_site.pred_x;
  assign state_site_pred_y       = state_site.pred_y;
  assign state_site_last         = state_site.last;

  assign perm_job_valid     = stub_job_valid;
  assign perm_job_frame_num = stub_job.frame_num;
  assign perm_job_clear     = stub_job.clear;
  assign perm_job_mode      = stub_job.mode;
  assign perm_job_sites     = stub_job.sites;
  assign perm_site_valid    = stub_site_valid;
  assign perm_site_site     = stub_site.site;
  assign perm_site_origin   = stub_site.origin;
  assign perm_site_fresh    = stub_site.fresh;
  assign perm_site_present  = stub_site.present;
  assign perm_site_species  = stub_site.species;
  assign perm_site_last     = stub_site.last;
  assign perm_answer_valid  = stub_answer_valid;
  assign perm_answer_ready  = stub_answer_ready;

endmodule
