+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/fe/ckb_fe_pkg.sv
rtl/wr/ckb_wr_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_ram_1r1w.sv
rtl/common/ckb_rr_arb.sv
rtl/common/ckb_rst_sync.sv
rtl/common/ckb_skid.sv
rtl/fe/ckb_fe.sv
rtl/fe/ckb_fe_ax.sv
rtl/fe/ckb_fe_b.sv
rtl/fe/ckb_fe_r.sv
rtl/fe/ckb_fe_rgen.sv
rtl/fe/ckb_fe_wgen.sv
rtl/fe/ckb_fe_wline.sv
rtl/wr/ckb_order_chain.sv
rtl/wr/ckb_wr.sv
rtl/wr/ckb_wr_alloc.sv
rtl/wr/ckb_wr_btable.sv
rtl/wr/ckb_wr_commit.sv
rtl/wr/ckb_wr_pick.sv
rtl/wr/ckb_wr_snoop.sv
rtl/wr/ckb_wr_trk.sv
rtl/rd/ckb_rd.sv
rtl/rd/ckb_rd_gen.sv
rtl/rd/ckb_rd_out.sv
rtl/rd/ckb_rd_pick.sv
rtl/rd/ckb_rd_trk.sv
rtl/fab/ckb_fab.sv
rtl/fab/ckb_fab_crd.sv
rtl/fab/ckb_fab_fault_mux.sv
rtl/fab/ckb_fab_link.sv
rtl/fab/ckb_fab_req.sv
rtl/fab/ckb_fab_rx.sv
rtl/fab/ckb_fab_rx_crd.sv
rtl/fab/ckb_fab_tx.sv
rtl/safety/ckb_safety.sv
rtl/safety/ckb_safety_wdog.sv
rtl/regs/ckb_regs.sv
rtl/ctrl/ckb_ctrl.sv
rtl/top/ckb_iob_core.sv
rtl/top/ckb_port_arb_wrr.sv
rtl/top/ckb_port_arb.sv
rtl/top/ckb_iob_x4.sv
