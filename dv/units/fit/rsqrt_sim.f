// Unit simulation of pxt_fit_rsqrt
rtl/common/pxt_pkg.sv
rtl/fit/pxt_fit_pkg.sv
rtl/fit/pxt_fit_rsqrt.sv
