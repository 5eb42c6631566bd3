rtl/iw_pkg.sv
rtl/iw_fifo.sv
dv/unit/fifo/tb_fifo_case.sv
dv/unit/fifo/tb_fifo.sv
