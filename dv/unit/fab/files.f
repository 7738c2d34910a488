+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_rr_arb.sv
rtl/fab/ckb_fab_link.sv
rtl/fab/ckb_fab_crd.sv
rtl/fab/ckb_fab_rx_crd.sv
rtl/fab/ckb_fab_fault_mux.sv
rtl/fab/ckb_fab_tx.sv
rtl/fab/ckb_fab_rx.sv
rtl/fab/ckb_fab_req.sv
rtl/fab/ckb_fab.sv
dv/unit/fab/tb_fab.sv
