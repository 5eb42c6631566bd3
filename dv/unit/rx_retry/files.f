rtl/iw_pkg.sv
rtl/iw_rx_pkg.sv
rtl/iw_crc32.sv
rtl/iw_secded_enc.sv
rtl/iw_rx_frame.sv
rtl/iw_rx_link.sv
rtl/iw_rx_verdict.sv
dv/unit/rx_retry/tb_rx_retry.sv
dv/c/iw_dpi.c
