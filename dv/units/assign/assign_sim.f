// Unit simulation of pxt_assign with its bound checker
rtl/common/pxt_pkg.sv
rtl/common/pxt_ram_1r1w.sv
-f dv/macros/macros.f
rtl/assign/pxt_assign_pkg.sv
rtl/assign/pxt_assign_row.sv
rtl/assign/pxt_assign_argmin.sv
rtl/assign/pxt_assign_km.sv
rtl/assign/pxt_assign.sv
dv/checkers/pxt_assign_chk.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_assign_binds.sv
