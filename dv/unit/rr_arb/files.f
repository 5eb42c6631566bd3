rtl/iw_pkg.sv
rtl/iw_rr_arb.sv
dv/unit/rr_arb/tb_rr_arb_case.sv
dv/unit/rr_arb/tb_rr_arb.sv
