# pxt_track_rotate with a free CORDIC and free sums: the lock rule's counts and the rotation events
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang pxt_pkg.sv pxt_track_pkg.sv pxt_track_cordic_free.sv pxt_track_rot_sums_free.sv pxt_track_turn.sv pxt_track_rot_pass.sv pxt_track_rotate.sv pxt_formal_reset.sv pxt_track_rotate_follow.sv pxt_track_rotate_prop.sv --top pxt_track_rotate
prep -top pxt_track_rotate

[files]
../../rtl/common/pxt_pkg.sv
../../rtl/track/pxt_track_pkg.sv
../../rtl/track/pxt_track_turn.sv
../../rtl/track/pxt_track_rot_pass.sv
../../rtl/track/pxt_track_rotate.sv
pxt_track_cordic_free.sv
pxt_track_rot_sums_free.sv
pxt_formal_reset.sv
../checkers/pxt_track_rotate_follow.sv
pxt_track_rotate_prop.sv
