# pxt_fifo at Width 2, Depth 2 and 4: order, content, count and full
[tasks]
d2
d4
cover

[options]
d2: mode prove
d4: mode prove
cover: mode cover
cover: depth 16

[engines]
d2: abc pdr
d4: abc pdr
cover: smtbmc yices

[script]
d2: read_slang pxt_fifo.sv pxt_formal_reset.sv pxt_stream_prop.sv pxt_fifo_prop.sv --top pxt_fifo -G Width=2 -G Depth=2
d4: read_slang pxt_fifo.sv pxt_formal_reset.sv pxt_stream_prop.sv pxt_fifo_prop.sv --top pxt_fifo -G Width=2 -G Depth=4
cover: read_slang pxt_fifo.sv pxt_formal_reset.sv pxt_stream_prop.sv pxt_fifo_prop.sv --top pxt_fifo -G Width=2 -G Depth=4
prep -top pxt_fifo

[files]
../../rtl/common/pxt_fifo.sv
pxt_formal_reset.sv
pxt_stream_prop.sv
pxt_fifo_prop.sv
