rtl/iw_pkg.sv
rtl/iw_alloc_pkg.sv
rtl/iw_alloc_pick.sv
rtl/iw_alloc_req.sv
rtl/iw_alloc_grant.sv
rtl/iw_alloc_accept.sv
rtl/iw_alloc_round.sv
rtl/iw_alloc_commit.sv
rtl/iw_alloc_refund.sv
rtl/iw_alloc_starve.sv
rtl/iw_rr_arb.sv
rtl/iw_vl_arb.sv
rtl/iw_sw_alloc.sv
dv/unit/sw_alloc/tb_sw_alloc_case.sv
dv/unit/sw_alloc_rate/tb_sw_alloc_rate.sv
