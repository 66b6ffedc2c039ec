// Rotating-mode arithmetic checker binds

bind pxt_track_cordic pxt_track_rot_chk #(
    .Kind   ("run"),
    .ResultW($bits({cordic_sin, cordic_cos, cordic_delta, cordic_mag})),
    .Cycles (80)
) u_pxt_track_rot_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (cordic_start),
    .busy  (cordic_busy),
    .done  (cordic_done),
    .clear (1'b0),
    .result({cordic_sin, cordic_cos, cordic_delta, cordic_mag})
);

bind pxt_track_turn pxt_track_rot_chk #(
    .Kind   ("stream"),
    .ResultW($bits({turn_out, turn_out_tag})),
    .Cycles (TurnLatency)
) u_pxt_track_rot_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (turn_in_valid),
    .busy  (1'b0),
    .done  (turn_out_valid),
    .clear (1'b0),
    .result({turn_out, turn_out_tag})
);

bind pxt_track_rot_sums pxt_track_rot_chk #(
    .Kind   ("sums"),
    .ResultW($bits(sums)),
    .Cycles (Stages)
) u_pxt_track_rot_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (sums_valid),
    .busy  (sums_busy),
    .done  (1'b0),
    .clear (sums_clear),
    .result(sums)
);

bind pxt_track_rot_sums pxt_track_rot_chk #(
    .Kind   ("run"),
    .ResultW($bits({resid_value, resid_ok})),
    .Cycles (ResStages + 1)
) u_pxt_track_rot_resid_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (resid_start),
    .busy  (|resid_stage_q),
    .done  (resid_done),
    .clear (1'b0),
    .result({resid_value, resid_ok})
);
