rtl/bn_pkg.sv
rtl/bn_tlp_if.sv
rtl/bn_beat_if.sv
rtl/bn_hdr_if.sv
rtl/bn_slot_if.sv
rtl/bn_ingress_if.sv
rtl/bn_egress_if.sv
rtl/bn_npt_alloc_if.sv
rtl/bn_cfg_if.sv
rtl/bn_sync.sv
rtl/bn_rst_sync.sv
rtl/bn_catch.sv
rtl/bn_clk_gate.sv
rtl/bn_rf_2c.sv
rtl/bn_ram_1p.sv
rtl/bn_rx_dec.sv
rtl/bn_rx.sv
rtl/bn_xlat.sv
rtl/bn_ord_gray.sv
rtl/bn_ord_gray_sync.sv
rtl/bn_ord_hold.sv
rtl/bn_credit.sv
rtl/bn_ord_ido.sv
rtl/bn_ord_wr.sv
rtl/bn_ord_wr_cpl.sv
rtl/bn_ord_clr.sv
rtl/bn_ord_rd_out.sv
rtl/bn_ord_rd_p.sv
rtl/bn_ord_rd_np.sv
rtl/bn_ord_rd_cpl.sv
rtl/bn_ord.sv
rtl/bn_npt_timer.sv
rtl/bn_npt_tags.sv
rtl/bn_npt_ingress.sv
rtl/bn_npt_cbuf.sv
rtl/bn_npt_drain.sv
rtl/bn_npt.sv
rtl/bn_tx_hold.sv
rtl/bn_tx_gen.sv
rtl/bn_tx_arb.sv
rtl/bn_tx.sv
rtl/bn_regs_err.sv
rtl/bn_regs_irq.sv
rtl/bn_regs.sv
rtl/bn_owed.sv
rtl/bn_pm.sv
rtl/bn_top.sv
