rtl/iw_fifo.sv
dv/formal/formal_fifo_checks.sv
dv/formal/formal_fifo.sv
dv/unit/formal_fifo/tb_formal_fifo.sv
