// Every synthesizable RTL file of Pyroxenite-ICT, package first.
// Paths are relative to the repository root; run tools from there.
// Macro models are not here: simulation adds dv/macros/macros.f, lint reads
// them as library files, synthesis lint as trusted black boxes.

// Shared package
rtl/common/pxt_pkg.sv

// Common library
rtl/common/pxt_reset_sync.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_sp.sv
rtl/common/pxt_ram_1r1w.sv
rtl/common/pxt_fifo.sv

// Unit submodules: each unit designer adds the unit's own submodule files
// here, in its section, before the unit's top file below.
// ingest:
rtl/ingest/pxt_ingest_convert.sv
// store:
// detect:
// ion bypass:
// track:
// assign:
rtl/assign/pxt_assign_row.sv
// result:
// regs:

// Unit tops
rtl/ingest/pxt_ingest.sv
rtl/store/pxt_frame_store.sv
rtl/detect/pxt_detector.sv
rtl/top/pxt_ion_bypass.sv
rtl/track/pxt_track.sv
rtl/assign/pxt_assign.sv
rtl/result/pxt_result.sv
rtl/regs/pxt_regs.sv

// Block top
rtl/top/pxt_top.sv
