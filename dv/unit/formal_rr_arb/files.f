rtl/iw_rr_arb.sv
dv/formal/formal_rr_arb_checks.sv
dv/formal/formal_rr_arb.sv
dv/unit/formal_rr_arb/tb_formal_rr_arb.sv
