[tasks]
prove
bound9
urgent1

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions iw_pkg.sv iw_order_lane.sv formal_lane.sv formal_lane_checks.sv --top formal_lane --blackboxed-module formal_lane_checks
delete =formal_lane_checks
prove: read_slang iw_pkg.sv formal_lane_checks.sv --top formal_lane_checks
bound9: read_slang iw_pkg.sv formal_lane_checks.sv --top formal_lane_checks -G PASS_BOUND=9
urgent1: read_slang iw_pkg.sv formal_lane_checks.sv --top formal_lane_checks -G URGENT_BOUND=1
setparam -unset PASS_BOUND -unset URGENT_BOUND -unset COUNT_W formal_lane/u_checks
hierarchy -check -top formal_lane
prep -top formal_lane

[files]
iw_pkg.sv build/formal/iw_pkg_cells4.sv
rtl/iw_order_lane.sv
dv/formal/formal_lane.sv
dv/formal/formal_lane_checks.sv
