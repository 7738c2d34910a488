[tasks]
arb_safe full unbounded
arb_acq_turn full bounded
arb_rel_turn full bounded
arb_reach full

[options]
unbounded: mode prove
bounded: mode bmc
arb_acq_turn: depth 16
arb_rel_turn: depth 16
arb_reach: mode cover
arb_reach: depth 16
timeout 900

[engines]
unbounded: abc pdr
bounded: abc bmc3
arb_reach: smtbmc yices

[script]
full: read_slang -D SYNTHESIS -D FORMAL --top ckb_hn_arb_formal -I rtl/common ckb_pkg.sv ckb_hn_pkg.sv ckb_rr_arb.sv ckb_skid.sv ckb_hn_arb.sv ckb_hn_arb_props.sv ckb_hn_arb_formal.sv
prep -flatten -top ckb_hn_arb_formal
setundef -undriven -anyseq
async2sync
chformal -lower
sim -clock clk_i -n 1 -w
memory_map
opt -full
opt_dff -sat
opt -full
opt_clean
arb_safe: select -set keep c:*p_arb_one_* c:*p_arb_up c:*p_arb_adm_* c:*p_arb_cap c:*p_arb_free c:*p_arb_wr_gap c:*p_arb_wr_cap c:*p_arb_rel_room
arb_acq_turn: select -set keep c:*p_arb_acq_turn
arb_rel_turn: select -set keep c:*p_arb_rel_turn
arb_reach: select -set keep t:$cover
chformal -remove t:$assert t:$cover %u @keep %d
select -list t:$assert t:$cover

[files]
rtl/common/ckb_assert.svh rtl/common/ckb_assert.svh
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/common/ckb_rr_arb.sv
rtl/common/ckb_skid.sv
rtl/hn/ckb_hn_arb.sv
dv/formal/ckb_hn_arb_props.sv
dv/formal/ckb_hn_arb_formal.sv
