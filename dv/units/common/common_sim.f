// Simulation list for the common-library unit tests: the package, the
// common RTL, the macro models, the common checkers and the binds file
// (binds of other units find no target here, which is only a warning).
rtl/common/pxt_pkg.sv
rtl/common/pxt_reset_sync.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_sp.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
-f dv/macros/macros.f
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
