rtl/iw_pkg.sv
rtl/iw_regs_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/iw_ram_1r1w.sv
rtl/iw_regs_port.sv
rtl/iw_regs_mrx.sv
rtl/iw_regs_mtx.sv
rtl/iw_regs_global.sv
rtl/iw_regs_ft.sv
rtl/iw_regs.sv
rtl/iw_err_mon_port.sv
rtl/iw_err_mon.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_hdr.c
