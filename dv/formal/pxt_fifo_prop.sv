// FIFO formal property bind

bind pxt_fifo pxt_stream_prop #(
    .Width(Width),
    .Depth(Depth)
) u_pxt_stream_prop (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
