rtl/iw_pkg.sv
rtl/iw_ram_1rw.sv
rtl/iw_ram_1r1w.sv
dv/unit/ram/tb_ram_case.sv
dv/unit/ram/tb_ram.sv
