// Fitter cover points

module pxt_fitter_cov (
    input logic clk,
    input logic rst_n,
    input logic out_ready,
    input logic queue_ready
);

  // Every FIFO full
  c_full_fit_out :
  cover property (@(posedge clk) disable iff (!rst_n) !out_ready);

  c_full_fit_queue :
  cover property (@(posedge clk) disable iff (!rst_n) !queue_ready);

endmodule
