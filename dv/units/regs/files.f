// Register unit test file list, paths from the repository root
rtl/common/pxt_pkg.sv
rtl/regs/pxt_regs_counters.sv
rtl/regs/pxt_regs_tmpl.sv
rtl/regs/pxt_regs_level.sv
rtl/regs/pxt_regs.sv
dv/checkers/pxt_first_edge.sv
dv/checkers/pxt_apb_chk.sv
dv/checkers/pxt_regs_chk.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_regs_binds.sv
dv/units/regs/pxt_regs_tb.sv
