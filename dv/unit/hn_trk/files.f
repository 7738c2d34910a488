+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/hn/ckb_hn_trk_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_rr_arb.sv
rtl/common/ckb_skid.sv
rtl/hn/ckb_hn_trk_rspq.sv
rtl/hn/ckb_hn_trk_snp.sv
rtl/hn/ckb_hn_trk_wr.sv
rtl/hn/ckb_hn_trk_ans.sv
rtl/hn/ckb_hn_trk_op.sv
rtl/hn/ckb_hn_trk_req.sv
rtl/hn/ckb_hn_trk.sv
dv/unit/hn_trk/tb_hn_trk.sv
