// Unit simulation of pxt_fitter with its bound checkers
rtl/common/pxt_pkg.sv
rtl/common/pxt_ram_sp.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
rtl/common/pxt_recip.sv
-f dv/macros/macros.f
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
rtl/fit/pxt_fitter.sv
dv/checkers/pxt_fitter_chk.sv
dv/checkers/pxt_fitter_cov.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_fitter_binds.sv
dv/checkers/binds/pxt_fitter_cov_binds.sv
