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
    input logic generator_ahead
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

endmodule
