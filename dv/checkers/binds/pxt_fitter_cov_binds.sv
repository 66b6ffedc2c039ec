// Fitter cover binds

bind pxt_fitter pxt_fitter_cov u_pxt_fitter_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_ready  (u_out.in_ready),
    .carry_ready(u_solve.u_carry.in_ready),
    .scale_ready(u_solve.u_scale.in_ready)
);
