// Template matcher unit test sources, relative to the repository root
rtl/common/pxt_pkg.sv
rtl/common/pxt_rsqrt_pkg.sv
rtl/match/pxt_match_pkg.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
rtl/common/pxt_rsqrt.sv
-f dv/macros/macros.f
rtl/match/pxt_match_mult.sv
rtl/match/pxt_match_tmpl.sv
rtl/match/pxt_match_load.sv
rtl/match/pxt_match_mac.sv
rtl/match/pxt_match_norm.sv
rtl/match/pxt_match_select.sv
rtl/match/pxt_match_out.sv
rtl/match/pxt_matcher.sv
dv/checkers/pxt_matcher_chk.sv
dv/checkers/pxt_matcher_cov.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_matcher_binds.sv
dv/checkers/binds/pxt_matcher_cov_binds.sv
