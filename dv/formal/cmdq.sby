[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions iw_pkg.sv iw_secded_enc.sv iw_secded_dec.sv iw_ram_1r1w.sv iw_fifo.sv iw_ibuf_cmdq.sv formal_cmdq.sv formal_cmdq_checks.sv --top formal_cmdq --blackboxed-module formal_cmdq_checks
delete =formal_cmdq_checks
read_slang iw_pkg.sv formal_cmdq_checks.sv --top formal_cmdq_checks
hierarchy -check -top formal_cmdq
prep -top formal_cmdq
memory_map

[files]
iw_pkg.sv build/formal/iw_pkg_cells4.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_ram_1r1w.sv
rtl/iw_fifo.sv
rtl/iw_ibuf_cmdq.sv
dv/formal/formal_cmdq.sv
dv/formal/formal_cmdq_checks.sv
