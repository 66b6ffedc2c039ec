// Detector cover points

module pxt_detector_cov (
    input logic clk,
    input logic rst_n,
    input logic cand_overflow
);

  c_candidate_129 :
  cover property (@(posedge clk) disable iff (!rst_n) cand_overflow);

endmodule
