// State discriminator cover points

module pxt_state_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       sum_write,
    input logic       sum_clipped,
    input logic       sum_saturated,
    input logic       class_valid,
    input logic       class_discriminated,
    input logic       class_rate_zero,
    input logic       class_hold,
    input logic       clamp_valid,
    input logic       clamp_hold,
    input logic       clamp_wide,
    input logic       clamp_narrow,
    input logic       remap_write,
    input logic       remap_fresh,
    input logic       remap_known,
    input logic       remap_inherit,
    input logic       report_valid,
    input logic [2:0] report_beats,
    input logic [1:0] bank_aborted,
    input logic       rec_valid,
    input logic       fields_held,
    input logic       window_req,
    input logic       window_issue,
    input logic       window_port_busy,
    input logic       level_class_write,
    input logic       frame_stale
);

  // Tracks of a rotating frame bound to an older job, left undiscriminated
  c_rotating_stale :
  cover property (@(posedge clk) disable iff (!rst_n) class_valid && frame_stale);

  // Aperture clipped by the window and aperture with a saturated pixel
  c_aperture_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) sum_write && sum_clipped);

  c_aperture_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) sum_write && sum_saturated);

  // Levels held by a zero rate and by a clipped or saturated count
  c_hold_rate_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      class_valid && class_discriminated && class_rate_zero);

  c_hold_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      class_valid && class_discriminated && class_hold);

  // Separation clamped at the upper and at the lower end of the band
  c_band_high :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_valid && !clamp_hold && clamp_wide);

  c_band_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      clamp_valid && !clamp_hold && !clamp_wide && clamp_narrow);

  // Levels reset by a key change, and a fresh site
  c_level_key_reset :
  cover property (@(posedge clk) disable iff (!rst_n) remap_write && remap_known && !remap_inherit);

  c_level_fresh :
  cover property (@(posedge clk) disable iff (!rst_n) remap_write && remap_fresh);

  // Report series of seven events, and a report offered while a bank is aborted
  c_report_seven :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid && report_beats == 3'd7);

  c_report_during_abort :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid && bank_aborted != '0);

  // Record words held until their fields are in
  c_record_held :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid && !fields_held);

  // Window read held back by the frame, and one made while levels are written back
  c_window_wait :
  cover property (@(posedge clk) disable iff (!rst_n) window_req && window_port_busy);

  c_window_during_update :
  cover property (@(posedge clk) disable iff (!rst_n) window_issue && level_class_write);

endmodule
