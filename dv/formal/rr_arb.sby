[tasks]
n3
n4

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang --ignore-assertions iw_rr_arb.sv formal_rr_arb.sv formal_rr_arb_checks.sv --top formal_rr_arb -G N=3 --blackboxed-module formal_rr_arb_checks
n4: read_slang --ignore-assertions iw_rr_arb.sv formal_rr_arb.sv formal_rr_arb_checks.sv --top formal_rr_arb -G N=4 --blackboxed-module formal_rr_arb_checks
delete =formal_rr_arb_checks
n3: read_slang formal_rr_arb_checks.sv --top formal_rr_arb_checks -G N=3
n4: read_slang formal_rr_arb_checks.sv --top formal_rr_arb_checks -G N=4
setparam -unset N formal_rr_arb/u_checks
hierarchy -check -top formal_rr_arb
prep -top formal_rr_arb
memory_map

[files]
rtl/iw_rr_arb.sv
dv/formal/formal_rr_arb.sv
dv/formal/formal_rr_arb_checks.sv
