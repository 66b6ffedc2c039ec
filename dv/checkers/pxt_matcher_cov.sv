// Template matcher cover points

module pxt_matcher_cov (
    input logic clk,
    input logic rst_n,
    input logic tag_ready,
    input logic result_ready,
    input logic row_ready
);

  // Every FIFO full
  c_full_match_tag :
  cover property (@(posedge clk) disable iff (!rst_n) !tag_ready);

  c_full_match_result :
  cover property (@(posedge clk) disable iff (!rst_n) !result_ready);

  c_full_match_row :
  cover property (@(posedge clk) disable iff (!rst_n) !row_ready);

endmodule
