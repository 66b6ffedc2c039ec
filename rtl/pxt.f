// Every synthesizable RTL file of Pyroxenite-ICT, package first.
// Paths are relative to the repository root; run tools from there.
// Macro models are not here: simulation adds dv/macros/macros.f, lint reads
// them as library files, synthesis lint as trusted black boxes.

// Shared package
rtl/common/pxt_pkg.sv

// Common library
rtl/common/pxt_reset_sync.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_sp.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv

// Unit submodules: each unit designer adds the unit's own submodule files
// here, in its section, before the unit's top file below.
// ingest:
rtl/ingest/pxt_ingest_pkg.sv
rtl/ingest/pxt_ingest_convert.sv
rtl/ingest/pxt_ingest_replace.sv
// store:
rtl/store/pxt_frame_store_writer.sv
rtl/store/pxt_frame_store_port.sv
// detect:
rtl/detect/pxt_det_pkg.sv
rtl/detect/pxt_det_hwin.sv
rtl/detect/pxt_det_read_seq.sv
rtl/detect/pxt_det_colsum.sv
rtl/detect/pxt_det_box.sv
rtl/detect/pxt_det_hgauss.sv
rtl/detect/pxt_det_vgauss.sv
rtl/detect/pxt_det_nms.sv
rtl/detect/pxt_det_cand_buf.sv
rtl/detect/pxt_det_frame_ctrl.sv
// match:
rtl/common/pxt_rsqrt_pkg.sv
rtl/common/pxt_rsqrt.sv
rtl/match/pxt_match_pkg.sv
rtl/match/pxt_match_mult.sv
rtl/match/pxt_match_tmpl.sv
rtl/match/pxt_match_load.sv
rtl/match/pxt_match_mac.sv
rtl/match/pxt_match_norm.sv
rtl/match/pxt_match_select.sv
rtl/match/pxt_match_out.sv
// fit:
rtl/common/pxt_recip.sv
rtl/fit/pxt_fit_pkg.sv
rtl/fit/pxt_fit_tables_pkg.sv
rtl/fit/pxt_fit_delay.sv
rtl/fit/pxt_fit_sum.sv
rtl/fit/pxt_fit_mul.sv
rtl/fit/pxt_fit_exp.sv
rtl/fit/pxt_fit_nbr.sv
rtl/fit/pxt_fit_lane.sv
rtl/fit/pxt_fit_prep.sv
rtl/fit/pxt_fit_rows.sv
rtl/fit/pxt_fit_hold.sv
rtl/fit/pxt_fit_mac.sv
rtl/fit/pxt_fit_scale.sv
rtl/fit/pxt_fit_ldl.sv
rtl/fit/pxt_fit_update.sv
rtl/fit/pxt_fit_solve.sv
rtl/fit/pxt_fit_rsqrt.sv
rtl/fit/pxt_fit_motion.sv
rtl/fit/pxt_fit_out.sv
// perm:
rtl/perm/pxt_perm_pkg.sv
rtl/perm/pxt_perm_rank.sv
rtl/perm/pxt_perm_linear.sv
rtl/perm/pxt_perm_exchange.sv
rtl/perm/pxt_perm_events.sv
// track:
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
// assign:
rtl/assign/pxt_assign_pkg.sv
rtl/assign/pxt_assign_row.sv
rtl/assign/pxt_assign_argmin.sv
rtl/assign/pxt_assign_km.sv
// result:
rtl/result/pxt_result_writer.sv
rtl/result/pxt_result_events.sv
// regs:
rtl/regs/pxt_regs_counters.sv
rtl/regs/pxt_regs_tmpl.sv
rtl/regs/pxt_regs_level.sv
// cal fetch:
rtl/ingest/pxt_cal_pkg.sv
rtl/ingest/pxt_cal_list.sv
rtl/ingest/pxt_cal_read.sv
// state:
rtl/state/pxt_state_pkg.sv
rtl/state/pxt_state_level.sv
rtl/state/pxt_state_read.sv
rtl/state/pxt_state_rec.sv
rtl/state/pxt_state_window.sv

// Unit tops
rtl/ingest/pxt_ingest.sv
rtl/store/pxt_frame_store.sv
rtl/detect/pxt_detector.sv
rtl/match/pxt_matcher.sv
rtl/fit/pxt_fitter.sv
rtl/track/pxt_track.sv
rtl/perm/pxt_perm.sv
rtl/assign/pxt_assign.sv
rtl/result/pxt_result.sv
rtl/regs/pxt_regs.sv
rtl/ingest/pxt_cal_fetch.sv
rtl/state/pxt_state.sv

// Block top
rtl/top/pxt_top.sv
