// Fitter cover binds

bind pxt_fitter pxt_fitter_cov u_pxt_fitter_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_ready      (u_out.in_ready),
    .queue_ready    (u_solve.queue_in_ready),
    .ion_taken      (u_prep.take_ion),
    .ion_passes     (4'((7'(u_prep.held_count_q) + 7'd7) >> 3)),
    .lanes_on       (4'(u_prep.stage_count_q)),
    .pass_launch    (u_prep.launch),
    .generator_ahead(u_prep.held_valid_q && u_prep.set_busy_q[u_prep.held_set])
);
