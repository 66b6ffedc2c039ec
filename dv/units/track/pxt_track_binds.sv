// Binds of the track table unit simulation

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

bind pxt_assign pxt_assign_chk u_pxt_assign_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match)
);

bind pxt_track pxt_track_chk u_pxt_track_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fit_track_valid         (fit_track_valid),
    .fit_track_ready         (fit_track_ready),
    .fit_track_beat          (fit_track_beat),
    .track_assign_job_valid  (track_assign_job_valid),
    .track_assign_job_ready  (track_assign_job_ready),
    .track_assign_job        (track_assign_job),
    .track_assign_cost_valid (track_assign_cost_valid),
    .track_assign_cost_ready (track_assign_cost_ready),
    .track_assign_cost       (track_assign_cost),
    .assign_track_match_valid(assign_track_match_valid),
    .assign_track_match_ready(assign_track_match_ready),
    .assign_track_match      (assign_track_match),
    .track_result_rec_valid  (track_result_rec_valid),
    .track_result_rec_ready  (track_result_rec_ready),
    .track_result_rec        (track_result_rec),
    .track_result_event_valid(track_result_event_valid),
    .track_result_event      (track_result_event),
    .track_count_ion_lost    (track_count_ion_lost)
);
