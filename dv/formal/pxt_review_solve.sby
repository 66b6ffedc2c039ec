# pxt_fit_solve queue and schedule with the datapath dropped: every system
# is taken, enters a period after the one before and leaves exactly once
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 110

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_fit_pkg.sv pxt_fifo.sv pxt_recip.sv pxt_fit_delay.sv pxt_fit_hold.sv pxt_fit_sum.sv pxt_fit_mac.sv pxt_fit_scale.sv pxt_fit_ldl.sv pxt_fit_update.sv pxt_fit_solve.sv pxt_formal_reset.sv pxt_review_solve_prop.sv --top pxt_fit_solve
prep -top pxt_fit_solve
# Drop the results, so that only the control is left to prove
delete -port pxt_fit_solve/upd_ion pxt_fit_solve/upd_param pxt_fit_solve/upd_converged pxt_fit_solve/upd_clipped pxt_fit_solve/upd_singular
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/fit/pxt_fit_pkg.sv
../../rtl/common/pxt_fifo.sv
../../rtl/common/pxt_recip.sv
../../rtl/fit/pxt_fit_delay.sv
../../rtl/fit/pxt_fit_hold.sv
../../rtl/fit/pxt_fit_sum.sv
../../rtl/fit/pxt_fit_mac.sv
../../rtl/fit/pxt_fit_scale.sv
../../rtl/fit/pxt_fit_ldl.sv
../../rtl/fit/pxt_fit_update.sv
../../rtl/fit/pxt_fit_solve.sv
pxt_formal_reset.sv
pxt_review_solve_prop.sv
