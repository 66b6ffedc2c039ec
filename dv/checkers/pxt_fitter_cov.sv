// Fitter cover points

module pxt_fitter_cov (
    input logic clk,
    input logic rst_n,
    input logic out_ready,
    input logic queue_ready,
    input logic ion_taken,
    input logic [3:0] ion_passes,
    input logic [3:0] lanes_on,
    input logic pass_launch,
    input logic generator_ahead,
    input logic ion_out,
    input pxt_pkg::pxt_motion_flags_t motion_flags,
    input logic band_clip,
    input logic frame_done,
    input logic [1:0] widths,
    input logic width_ions,
    input logic out_bypass_read,
    input logic out_bypass_write
);

  // Every FIFO full
  c_full_fit_out :
  cover property (@(posedge clk) disable iff (!rst_n) !out_ready);

  c_full_fit_queue :
  cover property (@(posedge clk) disable iff (!rst_n) !queue_ready);

  // Neighbour passes: none, one, every one of the eight, a partial last pass,
  // and the column factors of every set made ahead of the row pipeline
  c_no_pass :
  cover property (@(posedge clk) disable iff (!rst_n) ion_taken && ion_passes == 4'd0);

  c_one_pass :
  cover property (@(posedge clk) disable iff (!rst_n) ion_taken && ion_passes == 4'd1);

  c_eight_passes :
  cover property (@(posedge clk) disable iff (!rst_n) ion_taken && ion_passes == 4'd8);

  c_partial_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_launch && lanes_on != 4'd8);

  c_full_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_launch && lanes_on == 4'd8);

  c_sets_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) generator_ahead);

  // Width rounds: every motion flag on an ion beat, a squared width clamped
  // to its band, and frames of one and of two width rounds
  c_motion_estimated :
  cover property (@(posedge clk) disable iff (!rst_n) ion_out && motion_flags.estimated);

  c_motion_converged :
  cover property (@(posedge clk) disable iff (!rst_n) ion_out && motion_flags.converged);

  c_motion_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) ion_out && motion_flags.clipped);

  c_motion_singular :
  cover property (@(posedge clk) disable iff (!rst_n) ion_out && motion_flags.singular);

  c_motion_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ion_out && motion_flags.saturated);

  c_band_clip :
  cover property (@(posedge clk) disable iff (!rst_n) band_clip);

  c_one_width_round :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && width_ions && widths == 2'd1);

  c_two_width_rounds :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && width_ions && widths == 2'd2);

  // Output reads of squared widths that the width table does not hold yet:
  // any, and one in the cycle of the table write
  c_out_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) out_bypass_read);

  c_out_bypass_write :
  cover property (@(posedge clk) disable iff (!rst_n) out_bypass_write);

endmodule
