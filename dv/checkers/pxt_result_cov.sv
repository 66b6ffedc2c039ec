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
    input logic reorder_merged
);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) record_overflow);

  c_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_error);

  c_reorder_merged_in_queue :
  cover property (@(posedge clk) disable iff (!rst_n) reorder_merged);

  // Every FIFO full
  c_full_result_w :
  cover property (@(posedge clk) disable iff (!rst_n) !w_ready);

  c_full_event_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

endmodule
