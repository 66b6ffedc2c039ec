// Register file unit testbench top

module pxt_regs_tb
  import pxt_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [               ApbAddrW-1:0] paddr,
    input  logic [               ApbDataW-1:0] pwdata,
    input  logic [                        3:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic [               ApbDataW-1:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    output logic                               enable,
    output logic                               commit_pending,
    input  logic                               capture,
    input  logic                               frame_active,
    input  logic                               frame_held,
    output logic [                        1:0] cfg_mode,
    output logic [                IonCntW-1:0] cfg_ion_count,
    output logic [            SpeciesCntW-1:0] cfg_species_count,
    output logic [                       15:0] cfg_tmpl_size,
    output logic [                       31:0] cfg_psf_width,
    output logic [               FitIterW-1:0] cfg_fit_iters,
    output logic [                OriginW-1:0] cfg_win_x0,
    output logic [                OriginW-1:0] cfg_win_y0,
    output logic [                 WidthW-1:0] cfg_win_width,
    output logic [                HeightW-1:0] cfg_win_height,
    output logic                               cfg_tmpl_set,
    output logic [                CenterW-1:0] cfg_rot_center_x,
    output logic [                CenterW-1:0] cfg_rot_center_y,
    output logic [                 AngleW-1:0] cfg_rot_step,
    output logic                               live_cal_enable,
    output logic [                   PixW-1:0] live_cal_offset,
    output logic [                  GainW-1:0] live_cal_gain,
    output logic [                   BoxW-1:0] live_box_width,
    output logic [                       31:0] live_gauss_tap,
    output logic [                  PeakW-1:0] live_det_threshold,
    output logic [                 ScoreW-1:0] live_match_threshold,
    output logic [                 GainQW-1:0] live_track_alpha,
    output logic [                 GainQW-1:0] live_track_beta,
    output logic [      MaxSpecies*CoastW-1:0] live_coast_limit,
    output logic [                  CostW-1:0] live_skip_site_cost,
    output logic [                  CostW-1:0] live_skip_ion_cost,
    output logic [                 ScoreW-1:0] live_acquire_margin,
    output logic [                        3:0] live_acquire_frames,
    output logic [                 ScoreW-1:0] live_reorder_margin,
    output logic [                        3:0] live_reorder_frames,
    output logic [                       15:0] live_converge_threshold,
    output logic [             MaxSpecies-1:0] live_state_enable,
    output logic [   MaxSpecies*ApertureW-1:0] live_state_aperture,
    output logic [MaxSpecies*StateWeightW-1:0] live_state_weight,
    output logic [  MaxSpecies*StateRateW-1:0] live_state_rate,
    output logic [ MaxSpecies*StateCountW-1:0] live_state_dark,
    output logic [ MaxSpecies*StateCountW-1:0] live_state_bright,
    output logic [  MaxSpecies*StateBandW-1:0] live_state_band_low,
    output logic [  MaxSpecies*StateBandW-1:0] live_state_band_high,
    output logic [          MotionRoundsW-1:0] live_motion_rounds,
    output logic [             MaxSpecies-1:0] live_motion_enable,
    output logic [ MaxSpecies*MotionBaseW-1:0] live_motion_base,
    output logic [            MotionConvW-1:0] live_motion_converge,
    output logic [ MaxSpecies*MotionRateW-1:0] live_motion_rate,
    output logic [MaxSpecies*MotionLimitW-1:0] live_motion_limit,
    output logic [               RotGainW-1:0] live_rot_gain,
    output logic [                IonCntW-1:0] live_rot_min_tracks,
    output logic [              RotLimitW-1:0] live_rot_limit,
    output logic [           RotResidualW-1:0] live_rot_residual,
    output logic [              RotCoastW-1:0] live_rot_coast,
    input  logic [                 AngleW-1:0] rot_angle,
    input  logic [                 AngleW-1:0] rot_rate,
    output logic                               level_req,
    output logic [              IonIdxW+1:0] level_addr,
    input  logic                               level_ack,
    input  logic [               ApbDataW-1:0] level_data,
    output logic [          MaxIons*CostW-1:0] gate,
    output logic [               AxiAddrW-1:0] ring_base,
    output logic [               SlotIdxW-1:0] ring_slots,
    output logic [               SlotIdxW-1:0] ring_tail,
    output logic                               ring_clear,
    input  logic [               SlotIdxW-1:0] ring_head,
    input  logic                               inc_frame_seen,
    input  logic                               inc_frame_accepted,
    input  logic [         NumAbortCauses-1:0] inc_abort_cause,
    input  logic                               inc_flagged_pixel,
    input  logic                               inc_cal_error,
    input  logic                               inc_cand_overflow,
    input  logic                               inc_ion_overflow,
    input  logic                               inc_record_written,
    input  logic                               inc_record_overflow,
    input  logic                               inc_write_error,
    input  logic                               inc_event_dropped,
    input  logic                               inc_ion_lost,
    input  logic                               inc_reorder,
    input  logic                               inc_order_acquired,
    input  logic                               inc_state_dropped,
    input  logic                               inc_rot_coasted,
    input  logic                               inc_rot_rejected,
    input  logic                               inc_rot_lost,
    output logic                               irq,
    input  logic                               checks_paused
);

  // Pause the counter checks while the test forces counters near the wrap
  always @(posedge checks_paused) $assertkill(0, pxt_regs_tb.u_regs);
  always @(negedge checks_paused) $asserton(0, pxt_regs_tb.u_regs);

  pxt_cfg_t cfg;
  pxt_live_t live;
  logic [MaxIons-1:0][CostW-1:0] gate_table;
  pxt_count_inc_t count;

  // Template table of the matcher: takes every request at once and answers a
  // read in the next cycle
  logic tmpl_valid;
  pxt_tmpl_req_t tmpl_req;
  logic tmpl_rvalid_q;
  logic [TmplCoefW-1:0] tmpl_rdata_q;
  logic [TmplCoefW-1:0] tmpl_mem[2][MaxSpecies][MaxTmplSize][MaxTmplSize];

  always_ff @(posedge clk) begin
    tmpl_rvalid_q <= rst_n && tmpl_valid && !tmpl_req.write;
    if (tmpl_valid && tmpl_req.write) begin
      tmpl_mem[tmpl_req.set][tmpl_req.species][tmpl_req.row][tmpl_req.col] <= tmpl_req.data;
    end
    if (tmpl_valid && !tmpl_req.write) begin
      tmpl_rdata_q <= tmpl_mem[tmpl_req.set][tmpl_req.species][tmpl_req.row][tmpl_req.col];
    end
  end

  // Collect the increments
  always_comb begin
    count.frame_seen      = inc_frame_seen;
    count.frame_accepted  = inc_frame_accepted;
    count.abort_cause     = inc_abort_cause;
    count.flagged_pixel   = inc_flagged_pixel;
    count.cal_error       = inc_cal_error;
    count.cand_overflow   = inc_cand_overflow;
    count.ion_overflow    = inc_ion_overflow;
    count.record_written  = inc_record_written;
    count.record_overflow = inc_record_overflow;
    count.write_error     = inc_write_error;
    count.event_dropped   = inc_event_dropped;
    count.ion_lost        = inc_ion_lost;
    count.reorder         = inc_reorder;
    count.order_acquired  = inc_order_acquired;
    count.state_dropped   = inc_state_dropped;
    count.rot_coasted     = inc_rot_coasted;
    count.rot_rejected    = inc_rot_rejected;
    count.rot_lost        = inc_rot_lost;
  end

  pxt_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .regs_all_enable           (enable),
      .regs_ingest_cfg           (cfg),
      .regs_ingest_commit_pending(commit_pending),
      .ingest_regs_capture       (capture),
      .ingest_regs_frame_active  (frame_active),
      .ingest_regs_frame_held    (frame_held),
      .ingest_regs_frame_start   (1'b0),
      .ingest_regs_frame_set     (1'b0),
      .regs_all_live             (live),
      .regs_cal_offset_base      (),
      .regs_cal_gain_base        (),
      .regs_cal_stride           (),
      .regs_cal_bad_base         (),
      .regs_cal_bad_count        (),
      .regs_match_tmpl_valid     (tmpl_valid),
      .match_regs_tmpl_ready     (1'b1),
      .regs_match_tmpl_req       (tmpl_req),
      .match_regs_tmpl_rvalid    (tmpl_rvalid_q),
      .match_regs_tmpl_rdata     (tmpl_rdata_q),
      .match_regs_frame_done     (1'b0),
      .match_regs_frame_set      (1'b0),
      .regs_track_gate           (gate_table),
      .regs_result_ring_base     (ring_base),
      .regs_result_ring_slots    (ring_slots),
      .regs_result_ring_tail     (ring_tail),
      .regs_result_ring_clear    (ring_clear),
      .result_regs_ring_head     (ring_head),
      .regs_state_level_req      (level_req),
      .regs_state_level_addr     (level_addr),
      .state_regs_level_ack      (level_ack),
      .state_regs_level_data     (level_data),
      .track_regs_rot_angle      (rot_angle),
      .track_regs_rot_rate       (rot_rate),
      .all_regs_count            (count),
      .irq                       (irq)
  );

  // Spread the structures
  assign cfg_mode                = cfg.mode;
  assign cfg_ion_count           = cfg.ion_count;
  assign cfg_species_count       = cfg.species_count;
  assign cfg_tmpl_size           = cfg.tmpl_size;
  assign cfg_psf_width           = cfg.psf_width;
  assign cfg_fit_iters           = cfg.fit_iters;
  assign cfg_win_x0              = cfg.win_x0;
  assign cfg_win_y0              = cfg.win_y0;
  assign cfg_win_width           = cfg.win_width;
  assign cfg_win_height          = cfg.win_height;
  assign cfg_tmpl_set            = cfg.tmpl_set;
  assign cfg_rot_center_x        = cfg.rot_center_x;
  assign cfg_rot_center_y        = cfg.rot_center_y;
  assign cfg_rot_step            = cfg.rot_step;
  assign live_cal_enable         = live.cal_enable;
  assign live_cal_offset         = live.cal_offset;
  assign live_cal_gain           = live.cal_gain;
  assign live_box_width          = live.box_width;
  assign live_gauss_tap          = live.gauss_tap;
  assign live_det_threshold      = live.det_threshold;
  assign live_match_threshold    = live.match_threshold;
  assign live_track_alpha        = live.track_alpha;
  assign live_track_beta         = live.track_beta;
  assign live_coast_limit        = live.coast_limit;
  assign live_skip_site_cost     = live.skip_site_cost;
  assign live_skip_ion_cost      = live.skip_ion_cost;
  assign live_acquire_margin     = live.acquire_margin;
  assign live_acquire_frames     = live.acquire_frames;
  assign live_reorder_margin     = live.reorder_margin;
  assign live_reorder_frames     = live.reorder_frames;
  assign live_converge_threshold = live.converge_threshold;
  assign live_state_enable       = live.state.enable;
  assign live_state_aperture     = live.state.aperture;
  assign live_state_weight       = live.state.weight;
  assign live_state_rate         = live.state.rate;
  assign live_state_dark         = live.state.dark;
  assign live_state_bright       = live.state.bright;
  assign live_state_band_low     = live.state.band_low;
  assign live_state_band_high    = live.state.band_high;
  assign live_motion_rounds      = live.motion.rounds;
  assign live_motion_enable      = live.motion.enable;
  assign live_motion_base        = live.motion.base;
  assign live_motion_converge    = live.motion.converge;
  assign live_motion_rate        = live.motion.rate;
  assign live_motion_limit       = live.motion.limit;
  assign live_rot_gain           = live.rot.gain;
  assign live_rot_min_tracks     = live.rot.min_tracks;
  assign live_rot_limit          = live.rot.limit;
  assign live_rot_residual       = live.rot.residual;
  assign live_rot_coast          = live.rot.coast;
  assign gate                    = gate_table;

endmodule
