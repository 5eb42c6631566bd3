[tasks]
p32
p8

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
p32: read_slang --ignore-assertions iw_pkg.sv iw_alloc_pkg.sv iw_alloc_pick.sv iw_alloc_grant.sv iw_alloc_accept.sv ref_iw_alloc_pkg.sv ref_iw_alloc_pick.sv ref_iw_alloc_grant.sv ref_iw_alloc_accept.sv pick_miter.sv pick_miter_checks.sv --top pick_miter -G NUM_PORTS=32 --blackboxed-module pick_miter_checks
p8: read_slang --ignore-assertions iw_pkg.sv iw_alloc_pkg.sv iw_alloc_pick.sv iw_alloc_grant.sv iw_alloc_accept.sv ref_iw_alloc_pkg.sv ref_iw_alloc_pick.sv ref_iw_alloc_grant.sv ref_iw_alloc_accept.sv pick_miter.sv pick_miter_checks.sv --top pick_miter -G NUM_PORTS=8 --blackboxed-module pick_miter_checks
delete =pick_miter_checks
read_slang pick_miter_checks.sv --top pick_miter_checks
hierarchy -check -top pick_miter
prep -flatten -top pick_miter

[files]
../../rtl/iw_pkg.sv
../../rtl/iw_alloc_pkg.sv
../../rtl/iw_alloc_pick.sv
../../rtl/iw_alloc_grant.sv
../../rtl/iw_alloc_accept.sv
ref_iw_alloc_pkg.sv
ref_iw_alloc_pick.sv
ref_iw_alloc_grant.sv
ref_iw_alloc_accept.sv
pick_miter.sv
pick_miter_checks.sv
