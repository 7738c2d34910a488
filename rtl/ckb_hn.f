+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/hn/ckb_hn_regs_pkg.sv
rtl/hn/ckb_hn_port_pkg.sv
rtl/hn/ckb_hn_trk_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_skid.sv
rtl/common/ckb_rr_arb.sv
rtl/common/ckb_rst_sync.sv
rtl/common/ckb_ram_1r1w.sv
rtl/common/ckb_ram_1rw.sv
rtl/hn/ckb_hn_port_link.sv
rtl/hn/ckb_hn_port_rx.sv
rtl/hn/ckb_hn_port_tx.sv
rtl/hn/ckb_hn_port_crd_in.sv
rtl/hn/ckb_hn_port_crd_out.sv
rtl/hn/ckb_hn_port_queue.sv
rtl/hn/ckb_hn_port_req.sv
rtl/hn/ckb_hn_port_dat.sv
rtl/hn/ckb_hn_port_out.sv
rtl/hn/ckb_hn_port_fault.sv
rtl/hn/ckb_hn_port.sv
rtl/hn/ckb_hn_arb.sv
rtl/hn/ckb_hn_trk_rspq.sv
rtl/hn/ckb_hn_trk_snp.sv
rtl/hn/ckb_hn_trk_wr.sv
rtl/hn/ckb_hn_trk_ans.sv
rtl/hn/ckb_hn_trk_op.sv
rtl/hn/ckb_hn_trk_req.sv
rtl/hn/ckb_hn_trk.sv
rtl/hn/ckb_hn_sf_walk.sv
rtl/hn/ckb_hn_sf_lookup.sv
rtl/hn/ckb_hn_sf_update.sv
rtl/hn/ckb_hn_sf.sv
rtl/hn/ckb_hn_mem_ax.sv
rtl/hn/ckb_hn_mem_rd.sv
rtl/hn/ckb_hn_mem_wr.sv
rtl/hn/ckb_hn_mem.sv
rtl/hn/ckb_hn_lock.sv
rtl/hn/ckb_hn_safety.sv
rtl/hn/ckb_hn_regs.sv
rtl/hn/ckb_hn.sv
