// Template matcher cover binds

bind pxt_matcher pxt_matcher_cov u_pxt_matcher_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .tag_ready   (u_load.u_tag_fifo.in_ready),
    .result_ready(u_out.u_result_fifo.in_ready),
    .row_ready   (u_out.u_row_fifo.in_ready)
);
