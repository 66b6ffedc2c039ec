// Track table cover points

module pxt_track_cov (
    input logic clk,
    input logic rst_n,
    input logic ion_overflow,
    input logic record_ready,
    input logic search_ready
);

  c_ion_65 :
  cover property (@(posedge clk) disable iff (!rst_n) ion_overflow);

  // Every FIFO full
  c_full_track_record :
  cover property (@(posedge clk) disable iff (!rst_n) !record_ready);

  c_full_track_search :
  cover property (@(posedge clk) disable iff (!rst_n) !search_ready);

endmodule
