# pxt_result_events at full size: no state-changing event (rotation included) or report dropped while the stream is held
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_result_events.sv pxt_formal_reset.sv pxt_result_events_prop.sv --top pxt_result_events
prep -top pxt_result_events

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/result/pxt_result_events.sv
pxt_formal_reset.sv
pxt_result_events_prop.sv
