rtl/iw_pkg.sv
rtl/iw_tx_pkg.sv
rtl/iw_alloc_pkg.sv
rtl/iw_regs_pkg.sv
rtl/iw_rx_pkg.sv
rtl/iw_alloc_accept.sv
rtl/iw_alloc_commit.sv
rtl/iw_alloc_grant.sv
rtl/iw_alloc_pick.sv
rtl/iw_alloc_refund.sv
rtl/iw_alloc_starve.sv
rtl/iw_alloc_req.sv
rtl/iw_alloc_round.sv
rtl/iw_crc32.sv
rtl/iw_err_mon.sv
rtl/iw_err_mon_port.sv
rtl/iw_fifo.sv
rtl/iw_fwd_table.sv
rtl/iw_ibuf.sv
rtl/iw_ibuf_cmdq.sv
rtl/iw_ibuf_credit.sv
rtl/iw_ibuf_free.sv
rtl/iw_ibuf_held.sv
rtl/iw_ibuf_laneq.sv
rtl/iw_ibuf_rd.sv
rtl/iw_ibuf_release.sv
rtl/iw_ibuf_strand.sv
rtl/iw_ibuf_walk.sv
rtl/iw_ibuf_wr.sv
rtl/iw_lookup.sv
rtl/iw_order_lane.sv
rtl/iw_order_window.sv
rtl/iw_port.sv
rtl/iw_ram_1r1w.sv
rtl/iw_ram_1rw.sv
rtl/iw_regs.sv
rtl/iw_regs_ft.sv
rtl/iw_regs_global.sv
rtl/iw_regs_mrx.sv
rtl/iw_regs_mtx.sv
rtl/iw_regs_port.sv
rtl/iw_rr_arb.sv
rtl/iw_rx_frame.sv
rtl/iw_rx_link.sv
rtl/iw_rx_verdict.sv
rtl/iw_secded_dec.sv
rtl/iw_secded_enc.sv
rtl/iw_sw_alloc.sv
rtl/iw_switch.sv
rtl/iw_tx_credit.sv
rtl/iw_tx_ctl.sv
rtl/iw_tx_out.sv
rtl/iw_tx_link.sv
rtl/iw_tx_replay_store.sv
rtl/iw_tx_replay.sv
rtl/iw_vl_arb.sv
rtl/iw_stage.sv
rtl/iw_xbar.sv
