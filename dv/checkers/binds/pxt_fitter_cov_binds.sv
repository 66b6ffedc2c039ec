// Fitter cover binds

bind pxt_fitter pxt_fitter_cov u_pxt_fitter_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_ready  (u_out.in_ready),
    .queue_ready(u_solve.queue_in_ready)
);
