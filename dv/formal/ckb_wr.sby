[tasks]
order tracker bounded aiger
owner tracker bounded aiger
link tracker unbounded
lines tracker unbounded
retry tracker bounded aiger
commit tracker bounded aiger
burst full bounded
reach tracker
reach_burst full

[options]
unbounded: mode prove
bounded: mode bmc
order: depth 20
owner: depth 15
retry: depth 24
commit: depth 30
burst: depth 12
reach: mode cover
reach: depth 18
reach_burst: mode cover
reach_burst: depth 10
timeout 900

[engines]
unbounded: abc pdr
aiger: abc bmc3
burst: smtbmc yices
reach: smtbmc yices
reach_burst: smtbmc yices

[script]
tracker: read_slang -D SYNTHESIS -D FORMAL -D CKB_COMMIT_BOUND=16 --top ckb_wr_formal -I rtl/common ckb_pkg.sv ckb_wr_pkg.sv ckb_fifo.sv ckb_ram_1r1w.sv fakeregfile_128x64.sv ckb_wr_pick.sv ckb_order_chain.sv ckb_wr_trk.sv ckb_wr_snoop.sv ckb_wr_alloc.sv ckb_wr_commit.sv ckb_wr_btable_free.sv ckb_wr.sv ckb_wr_props.sv ckb_wr_formal.sv
full: read_slang -D SYNTHESIS -D FORMAL --top ckb_wr_formal -I rtl/common ckb_pkg.sv ckb_wr_pkg.sv ckb_fifo.sv ckb_ram_1r1w.sv fakeregfile_128x64.sv ckb_wr_pick.sv ckb_order_chain.sv ckb_wr_trk.sv ckb_wr_snoop.sv ckb_wr_alloc.sv ckb_wr_commit.sv ckb_wr_btable.sv ckb_wr.sv ckb_wr_props.sv ckb_wr_formal.sv
prep -flatten -top ckb_wr_formal
setundef -undriven -anyseq
async2sync
chformal -lower
sim -clock clk_i -n 1 -w
cutpoint w:u_wr.u_commit.row0_q w:u_wr.u_commit.row1_q
memory_map
tracker: opt -full
tracker: opt_dff -sat
opt_clean
order: select -set keep c:*p_order_*
owner: select -set keep c:*p_own_* c:*p_own_none_after_link_loss %d
link: select -set keep c:*p_own_none_after_link_loss
lines: select -set keep c:*p_alloc_* c:*p_end_*
retry: select -set keep c:*p_retry_*
commit: select -set keep c:*p_commit_*
burst: select -set keep c:*p_b_*
reach: select -set keep t:$cover c:*c_burst_answered %d
reach_burst: select -set keep c:*c_burst_answered
chformal -remove t:$assert t:$cover %u @keep %d
select -list t:$assert t:$cover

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
