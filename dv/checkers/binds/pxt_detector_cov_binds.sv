// Detector cover binds

bind pxt_detector pxt_detector_cov u_pxt_detector_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .cand_overflow(det_count_cand_overflow)
);
