// Fitter cover binds

bind pxt_fitter pxt_fitter_cov u_pxt_fitter_cov (
    .clk(clk),
    .rst_n(rst_n),
    .out_ready(u_output.u_out.in_ready),
    .queue_ready(u_solve.queue_in_ready),
    .ion_taken(u_prep.take_ion),
    .ion_passes(4'((7'(u_prep.held_count_q) + 7'd7) >> 3)),
    .lanes_on(4'(u_prep.stage_count_q)),
    .pass_launch(u_prep.launch),
    .generator_ahead(u_prep.held_valid_q && u_prep.set_busy_q[u_prep.held_set]),
    .ion_out(fit_track_valid && fit_track_ready && fit_track_beat.kind == BeatItem),
    .motion_flags(fit_track_beat.ion.motion.flags),
    .band_clip(width && u_solve.at[89] && !u_solve.u_update.singular && u_solve.u_update.pos_clip),
    .frame_done(release_half),
    .widths(widths_q),
    .width_ions(estimated_count_q != '0),
    .out_bypass_read(out_rd_en && u_motion.out_hit),
    .out_bypass_write(out_rd_en && u_motion.out_hit && u_motion.table_wr_en &&
                      u_motion.table_wr_addr == {widths_q[0], out_rd_ion})
);
