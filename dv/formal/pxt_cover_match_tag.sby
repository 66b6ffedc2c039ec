# pxt_match_load read tag FIFO under the frame store's fixed read latency
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_match_pkg.sv pxt_ram_1r1w_free.sv pxt_fifo.sv pxt_match_load.sv pxt_formal_reset.sv pxt_cover_match_tag_prop.sv --top pxt_match_load
prep -top pxt_match_load
# Drop the window data and the records, so that only the control is left to prove
delete -port pxt_match_load/win_wr_data pxt_match_load/records
flatten
# Let every stored candidate position take any value, so the start rule and
# the neighbour scan are free
cutpoint pxt_match_load/w:cand_x_q pxt_match_load/w:cand_y_q
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/match/pxt_match_pkg.sv
pxt_ram_1r1w_free.sv
../../rtl/common/pxt_fifo.sv
../../rtl/match/pxt_match_load.sv
pxt_formal_reset.sv
pxt_cover_match_tag_prop.sv
