# pxt_frame_store control at full geometry, RAM replaced by free read data
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_ram_sp_free.sv pxt_frame_store_writer.sv pxt_frame_store_port.sv pxt_frame_store.sv pxt_formal_reset.sv pxt_frame_store_prop.sv --top pxt_frame_store
prep -top pxt_frame_store
# Drop the pixel outputs, so that only the control is left to prove
delete -port pxt_frame_store/store_det_resp pxt_frame_store/store_match_resp pxt_frame_store/store_state_resp
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
pxt_ram_sp_free.sv
../../rtl/store/pxt_frame_store_writer.sv
../../rtl/store/pxt_frame_store_port.sv
../../rtl/store/pxt_frame_store.sv
pxt_formal_reset.sv
pxt_frame_store_prop.sv
