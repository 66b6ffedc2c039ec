// Common part checker binds

bind pxt_fifo pxt_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_pxt_fifo_chk (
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

bind pxt_skid pxt_skid_chk #(
    .Width(Width)
) u_pxt_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind pxt_ram_1r1w pxt_ram_1r1w_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pxt_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind pxt_ram_sp pxt_ram_sp_chk #(
    .Depth(Depth),
    .Width(Width)
) u_pxt_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
