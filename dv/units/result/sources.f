// Result unit test file list with every event source, paths from the repository root
rtl/common/pxt_pkg.sv
rtl/common/pxt_fifo.sv
rtl/common/pxt_ram_1r1w.sv
-f dv/macros/macros.f
rtl/result/pxt_result_writer.sv
rtl/result/pxt_result_events.sv
rtl/result/pxt_result.sv
dv/checkers/pxt_axi_chk.sv
dv/checkers/pxt_result_chk.sv
dv/checkers/pxt_result_cov.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_result_binds.sv
dv/checkers/binds/pxt_result_cov_binds.sv
dv/units/result/pxt_result_sources_tb.sv
