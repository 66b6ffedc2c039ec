# pxt_fit_rows system spacing, with the sums, the window data and the store
# addresses dropped
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 30
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_fit_pkg.sv pxt_fit_tables_pkg.sv pxt_fit_delay.sv pxt_fit_sum.sv pxt_fit_mul.sv pxt_fit_exp.sv pxt_fit_lane.sv pxt_fit_rows.sv pxt_formal_reset.sv pxt_cover_fit_rows_prop.sv --top pxt_fit_rows
prep -top pxt_fit_rows
# Drop the sums and the addresses, so that only the control is left to prove
delete -port pxt_fit_rows/sys pxt_fit_rows/sys_own pxt_fit_rows/win_rd_addr pxt_fit_rows/release_set pxt_fit_rows/take_set pxt_fit_rows/par_rd_addr pxt_fit_rows/col_rd_addr
flatten
# Map the tag pipeline to flops, which lets the induction close in seconds
memory_map
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/fit/pxt_fit_pkg.sv
../../rtl/fit/pxt_fit_tables_pkg.sv
../../rtl/fit/pxt_fit_delay.sv
../../rtl/fit/pxt_fit_sum.sv
../../rtl/fit/pxt_fit_mul.sv
../../rtl/fit/pxt_fit_exp.sv
../../rtl/fit/pxt_fit_lane.sv
../../rtl/fit/pxt_fit_rows.sv
pxt_formal_reset.sv
pxt_cover_fit_rows_prop.sv
