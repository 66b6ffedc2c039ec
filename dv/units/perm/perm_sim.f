// Unit simulation of pxt_perm with its bound checker
rtl/common/pxt_pkg.sv
rtl/perm/pxt_perm_pkg.sv
rtl/perm/pxt_perm_rank.sv
rtl/perm/pxt_perm_linear.sv
rtl/perm/pxt_perm_exchange.sv
rtl/perm/pxt_perm_events.sv
rtl/perm/pxt_perm.sv
dv/checkers/pxt_perm_chk.sv
dv/checkers/binds/pxt_perm_binds.sv
