// Unit simulation of pxt_track with pxt_assign and their bound checkers
rtl/common/pxt_pkg.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
-f dv/macros/macros.f
rtl/track/pxt_track_rot_table_pkg.sv
rtl/track/pxt_track_pkg.sv
rtl/track/pxt_track_cordic.sv
rtl/track/pxt_track_turn.sv
rtl/track/pxt_track_rot_sums.sv
rtl/track/pxt_track_rot_pass.sv
rtl/track/pxt_track_rotate.sv
rtl/track/pxt_track_sort.sv
rtl/track/pxt_track_dist.sv
rtl/track/pxt_track_cost.sv
rtl/track/pxt_track_update.sv
rtl/track/pxt_track_merge.sv
rtl/track/pxt_track_motion.sv
rtl/track/pxt_track_record.sv
rtl/track/pxt_track_issue.sv
rtl/track/pxt_track_search.sv
rtl/track/pxt_track_shift.sv
rtl/track/pxt_track_state_job.sv
rtl/track/pxt_track.sv
rtl/assign/pxt_assign_pkg.sv
rtl/assign/pxt_assign_row.sv
rtl/assign/pxt_assign_argmin.sv
rtl/assign/pxt_assign_km.sv
rtl/assign/pxt_assign.sv
dv/units/track/pxt_track_unit.sv
dv/units/track/pxt_track_rot_arith_tb.sv
dv/checkers/pxt_assign_chk.sv
dv/checkers/pxt_track_chk.sv
dv/checkers/pxt_track_cov.sv
dv/checkers/pxt_track_rot_chk.sv
dv/checkers/pxt_track_rotate_follow.sv
dv/checkers/pxt_track_rotate_chk.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_assign_binds.sv
dv/checkers/binds/pxt_track_binds.sv
dv/checkers/binds/pxt_track_cov_binds.sv
dv/checkers/binds/pxt_track_rot_binds.sv
dv/checkers/binds/pxt_track_rotate_binds.sv
