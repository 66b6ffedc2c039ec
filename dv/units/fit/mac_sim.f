// Unit simulation of pxt_fit_mac
rtl/common/pxt_pkg.sv
rtl/fit/pxt_fit_pkg.sv
rtl/fit/pxt_fit_sum.sv
rtl/fit/pxt_fit_mac.sv
