# pxt_result_writer head publication, record order and write burst order, staging RAM replaced by free read data
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_ram_1r1w_free.sv pxt_fifo.sv pxt_result_writer.sv pxt_formal_reset.sv pxt_result_writer_prop.sv --top pxt_result_writer
prep -top pxt_result_writer
# Drop the data output, so that only the control and the burst offsets are left to prove
delete -port pxt_result_writer/m_axi_wdata
opt_clean

[files]
../../rtl/common/pxt_pkg.sv
pxt_ram_1r1w_free.sv
../../rtl/common/pxt_fifo.sv
../../rtl/result/pxt_result_writer.sv
pxt_formal_reset.sv
pxt_result_writer_prop.sv
