// Template matcher checker binds

bind pxt_matcher pxt_matcher_chk u_pxt_matcher_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .det_match_valid       (det_match_valid),
    .det_match_ready       (det_match_ready),
    .det_match_beat        (det_match_beat),
    .match_store_req_valid (match_store_req_valid),
    .match_store_req_ready (match_store_req_ready),
    .match_store_req       (match_store_req),
    .store_match_resp_valid(store_match_resp_valid),
    .match_store_release   (match_store_release),
    .regs_match_tmpl_valid (regs_match_tmpl_valid),
    .match_regs_tmpl_ready (match_regs_tmpl_ready),
    .regs_match_tmpl_req   (regs_match_tmpl_req),
    .match_regs_tmpl_rvalid(match_regs_tmpl_rvalid),
    .match_regs_frame_done (match_regs_frame_done),
    .match_fit_valid       (match_fit_valid),
    .match_fit_ready       (match_fit_ready),
    .match_fit_beat        (match_fit_beat),
    .tag_fifo_ready        (u_load.tag_in_ready),
    .result_fifo_ready     (u_out.res_in_ready),
    .result_push           (u_out.result_valid),
    .row_fifo_ready        (u_out.row_fifo_in_ready),
    .row_push              (u_out.build_valid_q)
);
