# pxt_assign_km at two and four ions with the argmin model and free costs:
# the answer is a partial permutation, bounded from reset
[tasks]
i2
i4
cover

[options]
i2: mode bmc
i2: depth 40
i4: mode bmc
i4: depth 30
cover: mode cover
cover: depth 24

[engines]
i2: smtbmc yices
i4: smtbmc yices
cover: smtbmc yices

[script]
i2: read_slang -D PXT_KM_IDX_W=1 pxt_pkg_km_small.sv pxt_assign_pkg.sv pxt_assign_argmin_model.sv pxt_assign_km.sv pxt_formal_reset.sv pxt_assign_km_prop.sv --top pxt_assign_km
i4: read_slang -D PXT_KM_IDX_W=2 pxt_pkg_km_small.sv pxt_assign_pkg.sv pxt_assign_argmin_model.sv pxt_assign_km.sv pxt_formal_reset.sv pxt_assign_km_prop.sv --top pxt_assign_km
cover: read_slang -D PXT_KM_IDX_W=2 pxt_pkg_km_small.sv pxt_assign_pkg.sv pxt_assign_argmin_model.sv pxt_assign_km.sv pxt_formal_reset.sv pxt_assign_km_prop.sv --top pxt_assign_km
prep -top pxt_assign_km

[files]
pxt_pkg_km_small.sv
../../rtl/assign/pxt_assign_pkg.sv
pxt_assign_argmin_model.sv
../../rtl/assign/pxt_assign_km.sv
pxt_formal_reset.sv
pxt_assign_km_prop.sv
