# VL arbiter against the reference, registers matched by name
# Internal signals that now leave out the clear, which selects the outputs at the end, are
# compared through the outputs only (vl_unmatched.txt).
read_slang --ignore-assertions ../../rtl/iw_pkg.sv ../../rtl/iw_alloc_pkg.sv ../../rtl/iw_vl_arb.sv ref_iw_alloc_pkg.sv ref_iw_vl_arb.sv --top iw_vl_arb --top ref_iw_vl_arb
proc
rename ref_iw_vl_arb gold
rename iw_vl_arb gate
async2sync
equiv_make -blacklist vl_unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
