dv/tb/tb_port_if.sv
dv/tb/tb_apb_if.sv
+incdir+dv/tb
dv/tb/tb_switch_pkg.sv
dv/tb/tb_fabric_pkg.sv
dv/tb/tb_fabric.sv
dv/c/iw_dpi.c
