+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/wr/ckb_wr_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_ram_1r1w.sv
rtl/common/macro/fakeregfile_128x64.sv
rtl/wr/ckb_wr_pick.sv
rtl/wr/ckb_order_chain.sv
rtl/wr/ckb_wr_trk.sv
rtl/wr/ckb_wr_snoop.sv
rtl/wr/ckb_wr_alloc.sv
rtl/wr/ckb_wr_commit.sv
rtl/wr/ckb_wr_btable.sv
rtl/wr/ckb_wr.sv
dv/unit/wr/tb_wr.sv
dv/formal/ckb_wr_props.sv
