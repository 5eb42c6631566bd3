build/formal/iw_pkg_cells4.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_ram_1r1w.sv
rtl/iw_fifo.sv
rtl/iw_ibuf_cmdq.sv
dv/formal/formal_cmdq_checks.sv
dv/formal/formal_cmdq.sv
dv/unit/formal_cmdq/tb_formal_cmdq.sv
