[tasks]
depth4

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
depth4: read_slang --ignore-assertions iw_pkg.sv iw_secded_enc.sv iw_secded_dec.sv iw_ram_1r1w.sv iw_stage.sv formal_stage.sv formal_stage_checks.sv --top formal_stage -G DEPTH=4 --blackboxed-module formal_stage_checks
delete =formal_stage_checks
read_slang iw_pkg.sv formal_stage_checks.sv --top formal_stage_checks
hierarchy -check -top formal_stage
prep -top formal_stage
memory_map

[files]
iw_pkg.sv build/formal/iw_pkg_beat64.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_ram_1r1w.sv
rtl/iw_stage.sv
dv/formal/formal_stage.sv
dv/formal/formal_stage_checks.sv
