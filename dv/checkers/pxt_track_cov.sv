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
    input pxt_motion_flags_t estimate_flags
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

endmodule
