// Track table cover points

module pxt_track_cov
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ion_overflow,
    input logic record_ready,
    input logic search_ready,
    input logic state_job_valid,
    input logic state_job_ready,
    input logic state_site_valid,
    input logic state_site_ready,
    input logic motion_event_valid,
    input logic motion_event_rising,
    input logic alarm_lost,
    input logic estimate_offered,
    input pxt_motion_flags_t estimate_flags,
    // Rotating mode
    input logic rot_start,
    input logic rot_acquire,
    input logic rot_step_changed,
    input logic rot_predict_done,
    input logic [FrameNumW-1:0] rot_k,
    input logic rot_coasted,
    input logic rot_rejected,
    input logic rot_lost,
    input logic rot_accepted,
    input logic rot_locked,
    input logic rot_count_low,
    input logic rot_half_low,
    input logic rot_delta_over,
    input logic rot_residual_ok,
    input logic [AngleW-1:0] rot_angle,
    input logic rot_hold,
    input logic record_start,
    input logic rot_sites_full
);

  c_ion_65 :
  cover property (@(posedge clk) disable iff (!rst_n) ion_overflow);

  // Every FIFO full
  c_full_track_record :
  cover property (@(posedge clk) disable iff (!rst_n) !record_ready);

  c_full_track_search :
  cover property (@(posedge clk) disable iff (!rst_n) !search_ready);

  // State discriminator holding the job and its sites
  c_state_job_stall :
  cover property (@(posedge clk) disable iff (!rst_n) state_job_valid && !state_job_ready);

  c_state_site_stall :
  cover property (@(posedge clk) disable iff (!rst_n) state_site_valid && !state_site_ready);

  // Alarm changes, and an alarm that leaves with its lost track
  c_alarm_rise :
  cover property (@(posedge clk) disable iff (!rst_n) motion_event_valid && motion_event_rising);

  c_alarm_fall :
  cover property (@(posedge clk) disable iff (!rst_n) motion_event_valid && !motion_event_rising);

  c_alarm_lost :
  cover property (@(posedge clk) disable iff (!rst_n) alarm_lost);

  // Estimates refused by each flag, on a track whose estimator is on
  c_refused_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) estimate_offered && estimate_flags.clipped);

  c_refused_singular :
  cover property (@(posedge clk) disable iff (!rst_n) estimate_offered && estimate_flags.singular);

  c_refused_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      estimate_offered && estimate_flags.saturated);

  // Lock decisions
  c_rot_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(rot_accepted));

  c_rot_coasted :
  cover property (@(posedge clk) disable iff (!rst_n) rot_coasted);

  c_rot_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) rot_rejected);

  c_rot_lost :
  cover property (@(posedge clk) disable iff (!rst_n) rot_lost);

  c_rot_locked :
  cover property (@(posedge clk) disable iff (!rst_n) rot_locked);

  c_rot_acquired :
  cover property (@(posedge clk) disable iff (!rst_n) rot_start && rot_acquire);

  // Each test of the lock rule failing alone
  c_rot_coast_count :
  cover property (@(posedge clk) disable iff (!rst_n) rot_coasted && rot_count_low && !rot_half_low);

  c_rot_coast_half :
  cover property (@(posedge clk) disable iff (!rst_n) rot_coasted && !rot_count_low && rot_half_low);

  c_rot_reject_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rot_rejected && rot_delta_over && rot_residual_ok);

  c_rot_reject_residual :
  cover property (@(posedge clk) disable iff (!rst_n)
      rot_rejected && !rot_delta_over && !rot_residual_ok);

  // Frame gaps, a committed step change and a rejected frame's record
  c_rot_k_gap :
  cover property (@(posedge clk) disable iff (!rst_n) rot_predict_done && !rot_acquire && rot_k > 1);

  c_rot_step_change :
  cover property (@(posedge clk) disable iff (!rst_n) rot_start && !rot_acquire && rot_step_changed);

  c_rot_rejected_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_start && rot_hold);

  c_rot_64_sites :
  cover property (@(posedge clk) disable iff (!rst_n) rot_start && rot_sites_full);

  // The angle wrapping through a whole turn either way
  c_rot_wrap_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      {1'b0, rot_angle} + 25'(1 << (AngleW - 1)) < {1'b0, $past(rot_angle)});

  c_rot_wrap_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      {1'b0, $past(rot_angle)} + 25'(1 << (AngleW - 1)) < {1'b0, rot_angle});

endmodule
