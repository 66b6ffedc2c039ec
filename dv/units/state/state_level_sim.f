// Unit simulation of the state discriminator's level pipeline
rtl/common/pxt_pkg.sv
rtl/state/pxt_state_pkg.sv
rtl/state/pxt_state_level.sv
