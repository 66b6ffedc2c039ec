// Fitter cover points

module pxt_fitter_cov (
    input logic clk,
    input logic rst_n,
    input logic out_ready,
    input logic carry_ready,
    input logic scale_ready
);

  // Every FIFO full
  c_full_fit_out :
  cover property (@(posedge clk) disable iff (!rst_n) !out_ready);

  c_full_fit_carry :
  cover property (@(posedge clk) disable iff (!rst_n) !carry_ready);

  c_full_fit_scale :
  cover property (@(posedge clk) disable iff (!rst_n) !scale_ready);

endmodule
