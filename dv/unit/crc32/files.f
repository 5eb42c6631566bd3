rtl/iw_pkg.sv
rtl/iw_crc32.sv
dv/unit/crc32/tb_crc32.sv
dv/c/iw_dpi.c
