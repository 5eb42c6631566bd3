build/formal/iw_pkg_beat64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_ram_1r1w.sv
rtl/iw_stage.sv
dv/formal/formal_stage_checks.sv
dv/formal/formal_stage.sv
dv/unit/formal_stage/tb_formal_stage.sv
