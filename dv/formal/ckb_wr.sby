[tasks]
core_bmc core
burst_bmc burst

[options]
mode bmc
core: depth 25
burst: depth 20

[engines]
smtbmc yices

[script]
core: read_slang -D SYNTHESIS -D FORMAL --top ckb_wr_formal -I rtl/common ckb_pkg.sv ckb_wr_pkg.sv ckb_fifo.sv ckb_ram_1r1w.sv fakeregfile_128x64.sv ckb_wr_pick.sv ckb_order_chain.sv ckb_wr_trk.sv ckb_wr_snoop.sv ckb_wr_alloc.sv ckb_wr_commit.sv ckb_wr_btable_free.sv ckb_wr.sv ckb_wr_props.sv ckb_wr_formal.sv
burst: read_slang -D SYNTHESIS -D FORMAL --top ckb_wr_formal -I rtl/common ckb_pkg.sv ckb_wr_pkg.sv ckb_fifo.sv ckb_ram_1r1w.sv fakeregfile_128x64.sv ckb_wr_pick.sv ckb_order_chain.sv ckb_wr_trk.sv ckb_wr_snoop.sv ckb_wr_alloc.sv ckb_wr_commit.sv ckb_wr_btable.sv ckb_wr.sv ckb_wr_props.sv ckb_wr_formal.sv
prep -top ckb_wr_formal
core: chformal -assert -remove c:*p_b_*
burst: chformal -assert -remove c:*p_order_* c:*p_own_* c:*p_alloc_* c:*p_end_* c:*p_commit_* c:*p_retry_*
select -list t:$check

[files]
rtl/common/ckb_assert.svh rtl/common/ckb_assert.svh
rtl/pkg/ckb_pkg.sv
rtl/wr/ckb_wr_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_ram_1r1w.sv
dv/formal/fakeregfile_128x64.sv
rtl/wr/ckb_wr_pick.sv
rtl/wr/ckb_order_chain.sv
rtl/wr/ckb_wr_trk.sv
rtl/wr/ckb_wr_snoop.sv
rtl/wr/ckb_wr_alloc.sv
rtl/wr/ckb_wr_commit.sv
rtl/wr/ckb_wr_btable.sv
dv/formal/ckb_wr_btable_free.sv
rtl/wr/ckb_wr.sv
dv/formal/ckb_wr_props.sv
dv/formal/ckb_wr_formal.sv
