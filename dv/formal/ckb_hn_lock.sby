[tasks]
lock_answer plain bounded
lock_progress plain bounded
lock_live plain bounded
lock_kept plain bounded
lock_mutex polite bounded
lock_down plain bounded
lock_reach plain
lock_reach_polite polite

[options]
bounded: mode bmc
lock_answer: depth 10
lock_progress: depth 12
lock_live: depth 14
lock_kept: depth 13
lock_mutex: depth 10
lock_down: depth 10
lock_reach: mode cover
lock_reach: depth 14
lock_reach_polite: mode cover
lock_reach_polite: depth 14
timeout 900

[engines]
bounded: abc bmc3
lock_reach: smtbmc yices
lock_reach_polite: smtbmc yices

[script]
plain: read_slang -D SYNTHESIS -D FORMAL --top ckb_hn_lock_formal -I rtl/common ckb_pkg.sv ckb_hn_pkg.sv ckb_fifo.sv ckb_hn_lock.sv ckb_hn_lock_props.sv ckb_hn_lock_formal.sv
polite: read_slang -D SYNTHESIS -D FORMAL -D CKB_POLITE_AGENTS --top ckb_hn_lock_formal -I rtl/common ckb_pkg.sv ckb_hn_pkg.sv ckb_fifo.sv ckb_hn_lock.sv ckb_hn_lock_props.sv ckb_hn_lock_formal.sv
prep -flatten -top ckb_hn_lock_formal
setundef -undriven -anyseq
async2sync
chformal -lower
sim -clock clk_i -n 1 -w
memory_map
opt -full
opt_dff -sat
opt -full
opt_clean
lock_answer: select -set keep c:*p_answer_known c:*p_answer_order c:*p_model_room
lock_progress: select -set keep c:*p_answer_bound c:*p_hand_on_bound
lock_live: select -set keep c:*p_take_bound c:*p_done_bound c:*p_done_all_bound
lock_kept: select -set keep c:*p_kept_stop c:*p_kept_bound
lock_mutex: select -set keep c:*p_mutex
lock_down: select -set keep c:*p_done_up c:*p_answer_none_down c:*p_answer_hold c:*p_fault_*
lock_reach: select -set keep t:$cover
lock_reach_polite: select -set keep t:$cover
chformal -remove t:$assert t:$cover %u @keep %d
select -list t:$assert t:$cover

[files]
rtl/common/ckb_assert.svh rtl/common/ckb_assert.svh
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/common/ckb_fifo.sv
rtl/hn/ckb_hn_lock.sv
dv/formal/ckb_hn_lock_props.sv
dv/formal/ckb_hn_lock_formal.sv
