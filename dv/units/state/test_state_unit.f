// State discriminator smoke test sources, relative to the repository root
rtl/common/pxt_pkg.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
rtl/common/pxt_skid.sv
rtl/state/pxt_state_pkg.sv
rtl/state/pxt_state_level.sv
rtl/state/pxt_state_read.sv
rtl/state/pxt_state_rec.sv
rtl/state/pxt_state_window.sv
rtl/state/pxt_state.sv
-f dv/macros/macros.f
dv/checkers/pxt_first_edge.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_state_chk.sv
dv/checkers/pxt_state_cov.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_state_binds.sv
dv/checkers/binds/pxt_state_cov_binds.sv
