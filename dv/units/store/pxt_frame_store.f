// Frame store unit test sources, relative to the repository root
rtl/common/pxt_pkg.sv
rtl/common/pxt_ram_sp.sv
rtl/store/pxt_frame_store_writer.sv
rtl/store/pxt_frame_store_port.sv
rtl/store/pxt_frame_store.sv
dv/macros/fakeram7_2048x39.sv
dv/checkers/pxt_frame_store_chk.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_frame_store_binds.sv
