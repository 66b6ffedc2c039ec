# pxt_perm_events at full size: reorders and acquisitions never dropped, reports held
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
read_slang pxt_pkg.sv pxt_perm_pkg.sv pxt_perm_events.sv pxt_formal_reset.sv pxt_perm_events_prop.sv --top pxt_perm_events
prep -top pxt_perm_events

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/perm/pxt_perm_pkg.sv
../../rtl/perm/pxt_perm_events.sv
pxt_formal_reset.sv
pxt_perm_events_prop.sv
