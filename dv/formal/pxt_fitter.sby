# pxt_fitter window buffer halves and round tables at full size, with the
# column factors, row pipeline and solver cut and the RAMs free
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_fit_pkg.sv pxt_fit_tables_pkg.sv pxt_ram_sp_free.sv pxt_ram_1r1w_free.sv pxt_fifo.sv pxt_recip.sv pxt_fit_delay.sv pxt_fit_sum.sv pxt_fit_mul.sv pxt_fit_exp.sv pxt_fit_nbr.sv pxt_fit_lane.sv pxt_fit_prep.sv pxt_fit_rows.sv pxt_fit_hold.sv pxt_fit_mac.sv pxt_fit_scale.sv pxt_fit_ldl.sv pxt_fit_update.sv pxt_fit_solve.sv pxt_fit_rsqrt.sv pxt_fit_motion.sv pxt_fit_out.sv pxt_fitter.sv pxt_formal_reset.sv pxt_fitter_prop.sv --top pxt_fitter --blackboxed-module pxt_fit_prep --blackboxed-module pxt_fit_rows --blackboxed-module pxt_fit_solve --blackboxed-module pxt_fit_motion
# Let the units that compute the fit start, read, write and finish at any time
cutpoint -blackbox
hierarchy -top pxt_fitter
prep -top pxt_fitter
# Drop the ion fields, so that only the control is left to prove
delete -port pxt_fitter/fit_track_beat
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/fit/pxt_fit_pkg.sv
../../rtl/fit/pxt_fit_tables_pkg.sv
pxt_ram_sp_free.sv
pxt_ram_1r1w_free.sv
../../rtl/common/pxt_fifo.sv
../../rtl/common/pxt_recip.sv
../../rtl/fit/pxt_fit_delay.sv
../../rtl/fit/pxt_fit_sum.sv
../../rtl/fit/pxt_fit_mul.sv
../../rtl/fit/pxt_fit_exp.sv
../../rtl/fit/pxt_fit_nbr.sv
../../rtl/fit/pxt_fit_lane.sv
../../rtl/fit/pxt_fit_prep.sv
../../rtl/fit/pxt_fit_rows.sv
../../rtl/fit/pxt_fit_hold.sv
../../rtl/fit/pxt_fit_mac.sv
../../rtl/fit/pxt_fit_scale.sv
../../rtl/fit/pxt_fit_ldl.sv
../../rtl/fit/pxt_fit_update.sv
../../rtl/fit/pxt_fit_solve.sv
../../rtl/fit/pxt_fit_rsqrt.sv
../../rtl/fit/pxt_fit_motion.sv
../../rtl/fit/pxt_fit_out.sv
../../rtl/fit/pxt_fitter.sv
pxt_formal_reset.sv
pxt_fitter_prop.sv
