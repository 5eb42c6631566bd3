# Request stage against the reference, at 8 ports, without the outputs the reference lacks
read_slang --ignore-assertions ../../rtl/iw_pkg.sv ../../rtl/iw_alloc_pkg.sv ../../rtl/iw_alloc_pick.sv ../../rtl/iw_alloc_req.sv ref_iw_alloc_pkg.sv ref_iw_alloc_pick.sv ref_iw_alloc_req.sv --top iw_alloc_req --top ref_iw_alloc_req -G NUM_PORTS=8
proc
setattr -mod -unset top
flatten
rename ref_iw_alloc_req gold
rename iw_alloc_req gate
delete -port gate/o_tier gate/o_pick gate/o_in_class gate/i_class gate/i_tier_lane
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
