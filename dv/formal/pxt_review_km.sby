# pxt_assign_km: a second finished job within the depths of the bounded
# partial-permutation proof (40 cycles at two ions, 30 at four)
[tasks]
i2
i4

[options]
mode cover
i2: depth 40
i4: depth 30

[engines]
smtbmc yices

[script]
i2: read_slang -D PXT_KM_IDX_W=1 pxt_pkg_km_small.sv pxt_assign_pkg.sv pxt_assign_argmin_model.sv pxt_assign_km.sv pxt_formal_reset.sv pxt_assign_km_prop.sv pxt_review_km_prop.sv --top pxt_assign_km
i4: read_slang -D PXT_KM_IDX_W=2 pxt_pkg_km_small.sv pxt_assign_pkg.sv pxt_assign_argmin_model.sv pxt_assign_km.sv pxt_formal_reset.sv pxt_assign_km_prop.sv pxt_review_km_prop.sv --top pxt_assign_km
prep -top pxt_assign_km

[files]
pxt_pkg_km_small.sv
../../rtl/assign/pxt_assign_pkg.sv
pxt_assign_argmin_model.sv
../../rtl/assign/pxt_assign_km.sv
pxt_formal_reset.sv
pxt_assign_km_prop.sv
pxt_review_km_prop.sv
