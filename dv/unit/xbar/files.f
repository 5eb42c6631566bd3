rtl/iw_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/iw_ram_1r1w.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_stage.sv
rtl/iw_xbar.sv
dv/unit/xbar/tb_xbar.sv
