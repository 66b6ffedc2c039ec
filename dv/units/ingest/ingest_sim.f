// Ingest unit test sources, relative to the repository root
rtl/common/pxt_pkg.sv
rtl/common/pxt_reset_sync.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_1r1w.sv
rtl/ingest/pxt_ingest_pkg.sv
rtl/ingest/pxt_cal_pkg.sv
rtl/ingest/pxt_ingest_convert.sv
rtl/ingest/pxt_ingest_replace.sv
rtl/ingest/pxt_cal_list.sv
rtl/ingest/pxt_cal_read.sv
rtl/ingest/pxt_cal_fetch.sv
rtl/ingest/pxt_ingest.sv
dv/macros/fakeregfile_128x64.sv
dv/checkers/pxt_first_edge.sv
dv/checkers/pxt_axis_chk.sv
dv/checkers/pxt_ingest_chk.sv
dv/checkers/pxt_cal_fetch_chk.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_ingest_binds.sv
dv/checkers/binds/pxt_cal_fetch_binds.sv
dv/units/ingest/pxt_ingest_tb.sv
