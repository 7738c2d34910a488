+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_skid.sv
rtl/common/ckb_rr_arb.sv
rtl/common/ckb_ram_1r1w.sv
rtl/common/macro/fakeregfile_128x64.sv
rtl/rd/ckb_rd_trk.sv
rtl/rd/ckb_rd_gen.sv
rtl/rd/ckb_rd_out.sv
rtl/rd/ckb_rd_pick.sv
rtl/rd/ckb_rd.sv
dv/unit/rd/tb_rd_env.sv
dv/unit/rd/tb_rd.sv
