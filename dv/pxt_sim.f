// Simulation file list: the design, the macro models, the bound checkers.
// Paths are relative to the repository root.
-f rtl/pxt.f
-f dv/macros/macros.f

// Bound checkers and their helper (one module a file), then every bind
dv/checkers/pxt_first_edge.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/pxt_axi_chk.sv
dv/checkers/pxt_result_chk.sv
dv/checkers/pxt_result_cov.sv
dv/checkers/pxt_apb_chk.sv
dv/checkers/pxt_regs_chk.sv
dv/checkers/pxt_frame_store_chk.sv
dv/checkers/pxt_track_chk.sv
dv/checkers/pxt_track_cov.sv
dv/checkers/pxt_track_rot_chk.sv
dv/checkers/pxt_track_rotate_follow.sv
dv/checkers/pxt_track_rotate_chk.sv
dv/checkers/pxt_assign_chk.sv
dv/checkers/pxt_axis_chk.sv
dv/checkers/pxt_ingest_chk.sv
dv/checkers/pxt_detector_chk.sv
dv/checkers/pxt_detector_cov.sv
dv/checkers/pxt_perm_chk.sv
dv/checkers/pxt_matcher_chk.sv
dv/checkers/pxt_matcher_cov.sv
dv/checkers/pxt_fitter_chk.sv
dv/checkers/pxt_fitter_cov.sv
dv/checkers/pxt_cal_fetch_chk.sv
dv/checkers/pxt_state_chk.sv
dv/checkers/pxt_state_cov.sv
dv/checkers/pxt_top_chk.sv
dv/checkers/pxt_top_cov.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_ingest_binds.sv
dv/checkers/binds/pxt_frame_store_binds.sv
dv/checkers/binds/pxt_detector_binds.sv
dv/checkers/binds/pxt_detector_cov_binds.sv
dv/checkers/binds/pxt_track_binds.sv
dv/checkers/binds/pxt_track_cov_binds.sv
dv/checkers/binds/pxt_track_rot_binds.sv
dv/checkers/binds/pxt_track_rotate_binds.sv
dv/checkers/binds/pxt_assign_binds.sv
dv/checkers/binds/pxt_result_binds.sv
dv/checkers/binds/pxt_result_cov_binds.sv
dv/checkers/binds/pxt_regs_binds.sv
dv/checkers/binds/pxt_perm_binds.sv
dv/checkers/binds/pxt_matcher_binds.sv
dv/checkers/binds/pxt_matcher_cov_binds.sv
dv/checkers/binds/pxt_fitter_binds.sv
dv/checkers/binds/pxt_fitter_cov_binds.sv
dv/checkers/binds/pxt_cal_fetch_binds.sv
dv/checkers/binds/pxt_state_binds.sv
dv/checkers/binds/pxt_state_cov_binds.sv
dv/checkers/binds/pxt_top_binds.sv
dv/checkers/binds/pxt_top_cov_binds.sv
