`verilator_config
// Lint waivers for the Verilator lint step. One rule per entry, each
// with its reason. Waivers inside the code are lint_off comments next to
// the line they cover, with a reason beside them.

// pxt_pkg.sv holds the constants of every unit; a build in which a unit does
// not (yet) use some of them is normal and not a defect.
lint_off -rule UNUSEDPARAM -file "*rtl/common/pxt_pkg.sv"
