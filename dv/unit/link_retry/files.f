rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/iw_pkg.sv
rtl/iw_tx_pkg.sv
rtl/iw_rx_pkg.sv
rtl/iw_crc32.sv
rtl/iw_fifo.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/iw_ram_1rw.sv
rtl/iw_ram_1r1w.sv
rtl/iw_rx_frame.sv
rtl/iw_rx_link.sv
rtl/iw_rx_verdict.sv
rtl/iw_tx_credit.sv
rtl/iw_tx_ctl.sv
rtl/iw_tx_out.sv
rtl/iw_tx_link.sv
rtl/iw_tx_replay_store.sv
rtl/iw_tx_replay.sv
dv/unit/link_retry/tb_link_retry.sv
dv/c/iw_dpi.c
