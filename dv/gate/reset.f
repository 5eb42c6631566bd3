rtl/iw_pkg.sv
rtl/iw_regs_pkg.sv
rtl/iw_alloc_pkg.sv
dv/gate/gate_reset_pkg.sv
dv/gate/gate_known.sv
dv/gate/gate_reset_run.sv
