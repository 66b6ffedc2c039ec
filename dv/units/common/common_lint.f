// Lint/elab build of the common library: every storage mapping through
// the wrapper pxt_common_lint (top). Macro models come from the tools' flags.
rtl/common/pxt_pkg.sv
rtl/common/pxt_reset_sync.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_sp.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv
dv/units/common/pxt_common_lint.sv
