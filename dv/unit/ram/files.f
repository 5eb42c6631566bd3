rtl/iw_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/iw_ram_1rw.sv
rtl/iw_ram_1r1w.sv
dv/unit/ram/tb_ram_case.sv
dv/unit/ram/tb_ram.sv
