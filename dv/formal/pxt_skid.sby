# pxt_skid at Width 2: order, content, occupancy and full
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang pxt_skid.sv pxt_formal_reset.sv pxt_stream_prop.sv pxt_skid_prop.sv --top pxt_skid -G Width=2
prep -top pxt_skid

[files]
../../rtl/common/pxt_skid.sv
pxt_formal_reset.sv
pxt_stream_prop.sv
pxt_skid_prop.sv
