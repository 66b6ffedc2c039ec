// Result writer cover points

module pxt_result_cov (
    input logic clk,
    input logic rst_n,
    input logic record_overflow,
    input logic bvalid,
    input logic bready,
    input logic bresp_error,
    input logic w_ready,
    input logic queue_full,
    input logic reorder_merged,
    input logic series_take,
    input logic series_full,
    input logic series_dropped,
    input logic series_blocked,
    input logic motion_merged,
    input logic rotation_merged,
    input logic rotation_with_lost,
    input logic record_longest
);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) record_overflow);

  c_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_error);

  c_reorder_merged_in_queue :
  cover property (@(posedge clk) disable iff (!rst_n) reorder_merged);

  // State report series taken, taken at seven beats, dropped, and dropped
  // with room left because a pending register was occupied
  c_state_series_taken :
  cover property (@(posedge clk) disable iff (!rst_n) series_take);

  c_state_series_seven :
  cover property (@(posedge clk) disable iff (!rst_n) series_take && series_full);

  c_state_series_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) series_dropped);

  c_state_series_pending :
  cover property (@(posedge clk) disable iff (!rst_n) series_dropped && series_blocked);

  // A motion event merged into its occupied pending register
  c_motion_merged :
  cover property (@(posedge clk) disable iff (!rst_n) motion_merged);

  // A rotation event merged into its occupied pending register, and one
  // parked there while the ion-lost register is also occupied
  c_rotation_merged :
  cover property (@(posedge clk) disable iff (!rst_n) rotation_merged);

  c_rotation_beside_lost :
  cover property (@(posedge clk) disable iff (!rst_n) rotation_with_lost);

  // A record of 64 ions, 198 words, taken whole
  c_record_198_words :
  cover property (@(posedge clk) disable iff (!rst_n) record_longest);

  // Every FIFO full
  c_full_result_w :
  cover property (@(posedge clk) disable iff (!rst_n) !w_ready);

  c_full_event_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

endmodule
