rtl/iw_pkg.sv
rtl/iw_secded_enc.sv
rtl/iw_secded_dec.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/iw_ram_1rw.sv
rtl/iw_ram_1r1w.sv
rtl/iw_fifo.sv
rtl/iw_rr_arb.sv
rtl/iw_ibuf_free.sv
rtl/iw_ibuf_credit.sv
rtl/iw_ibuf_strand.sv
rtl/iw_ibuf_laneq.sv
rtl/iw_ibuf_cmdq.sv
rtl/iw_ibuf_release.sv
rtl/iw_ibuf_held.sv
rtl/iw_ibuf_walk.sv
rtl/iw_ibuf_rd.sv
rtl/iw_ibuf_wr.sv
rtl/iw_ibuf.sv
dv/unit/ibuf/tb_ibuf.sv
