# pxt_cal_fetch read address channel: an address held until it is taken,
# with the row reader and buffer RAMs cut as in pxt_cal_fetch.sby
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_ingest_pkg.sv pxt_cal_pkg.sv pxt_ram_1r1w_free.sv pxt_cal_list.sv pxt_cal_read.sv pxt_cal_fetch.sv pxt_formal_reset.sv pxt_cal_fetch_prop.sv pxt_review_cal_fetch_prop.sv --top pxt_cal_fetch
prep -top pxt_cal_fetch
flatten
# Let the row reader release buffers and end frames at any time
cutpoint pxt_cal_fetch/c:u_read.*
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/ingest/pxt_ingest_pkg.sv
../../rtl/ingest/pxt_cal_pkg.sv
pxt_ram_1r1w_free.sv
../../rtl/ingest/pxt_cal_list.sv
../../rtl/ingest/pxt_cal_read.sv
../../rtl/ingest/pxt_cal_fetch.sv
pxt_formal_reset.sv
pxt_cal_fetch_prop.sv
pxt_review_cal_fetch_prop.sv
