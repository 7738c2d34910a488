// Release queue and write entries: application order, refusals, memory writes and write-acks.
module ckb_hn_trk_wr
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_trk_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumAgents-1:0] down_i,

    input logic                     adm_valid_i,
    input ckb_hn_req_t              adm_i,
    input logic        [WrEntW-1:0] adm_entry_i,

    output logic              wr_free_o,
    output logic [WrEntW-1:0] wr_free_entry_o,
    output logic              rel_room_o,

    output logic [NumAgents-1:0][WrEntW:0] wr_count_o,  // write entries held per agent

    // SF_REL offer and the results of SF_REL
    output logic           op_valid_o,
    output ckb_hn_sf_req_t op_o,
    input  logic           op_take_i,
    input  logic           sf_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_sf_rsp_t sf_rsp_i,        // only the kind of result and the parity error
    // verilator lint_on UNUSEDSIGNAL

    output logic              mwr_valid_o,
    output ckb_hn_mem_wr_t    mwr_o,
    input  logic              mwr_ready_i,
    input  logic              mwr_done_valid_i,
    input  ckb_hn_mem_wdone_t mwr_done_i,

    // line check of a memory read
    input  logic [LineAddrW-1:0] chk_laddr_i,
    output logic                 chk_block_o,

    input  logic        [NumAgents-1:0] room_i,
    output logic                        ack_valid_o,
    output logic        [   AgentW-1:0] ack_agent_o,
    output ckb_hn_rsp_t                 ack_o,

    output logic              stale_valid_o,
    output logic [AgentW-1:0] stale_agent_o,
    output logic              stale_event_o,
    output logic              refuse_event_o
);

  localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1;

  // WRITE ENTRIES
  ckb_hn_we_state_e st_q[NumWrEnt];
  ckb_hn_we_state_e st_d[NumWrEnt];
  logic [NumWrEnt-1:0][AgentW-1:0] ent_agent_q;
  logic [NumWrEnt-1:0][TxnW-1:0] ent_txn_q;
  logic [NumWrEnt-1:0][LineAddrW-1:0] ent_laddr_q;
  logic [NumWrEnt-1:0][AddrBytes-1:0] ent_apar_q;
  logic [NumWrEnt-1:0][LineBytes-1:0] ent_mask_q;
  logic [NumWrEnt-1:0][DomW-1:0] ent_domain_q;
  logic [NumWrEnt-1:0][SeqW-1:0] ent_seq_q;
  logic [NumWrEnt-1:0] ent_ordered_q;
  logic [NumWrEnt-1:0] ent_err_q, ent_err_d;
  logic [NumWrEnt-1:0] ent_skip_q, ent_skip_d;
  logic [NumWrEnt-1:0] ent_drop_q, ent_drop_d;
  logic [NumWrEnt-1:0][WrEntW-1:0] ent_next_q;

  logic adm_wl;
  assign adm_wl = adm_valid_i && (adm_i.kind == KIND_WR_LINE);

  // RELEASE QUEUE
  // Three pointers: admission (tail), SF_REL issue and application (head).
  ckb_hn_relq_t relq_q[RelQDepth];
  logic [RelQW:0] head_q, head_d;
  logic [RelQW:0] issue_q, issue_d;
  logic [RelQW:0] tail_q, tail_d;
  logic [RelQW:0] count_d;
  logic room_q;
  ckb_hn_relq_t adm_item;
  // Each pointer reads the fields it needs
  // verilator lint_off UNUSEDSIGNAL
  ckb_hn_relq_t issue_item;
  ckb_hn_relq_t head_item;
  // verilator lint_on UNUSEDSIGNAL
  logic issue_any;
  logic range_resolve;
  logic rel_result;

  assign adm_item.is_wl = (adm_i.kind == KIND_WR_LINE);
  assign adm_item.entry = adm_entry_i;
  assign adm_item.agent = adm_i.agent;
  assign adm_item.laddr = adm_i.laddr;
  assign adm_item.range_err = adm_i.range_err;
  assign adm_item.data_err = adm_i.data_err;
  assign adm_item.ordered = adm_i.ordered;
  assign adm_item.domain = adm_i.domain;
  assign adm_item.mask_zero = (adm_i.mask == '0);

  assign issue_item = relq_q[issue_q[RelQW-1:0]];
  assign head_item = relq_q[head_q[RelQW-1:0]];
  assign issue_any = (issue_q != tail_q);

  // A message outside the range sends no SF_REL. It is applied only when nothing is in flight
  // ahead of it, so that its application never meets an SF_REL result.
  assign op_valid_o = issue_any && !issue_item.range_err;
  assign range_resolve = issue_any && issue_item.range_err && (issue_q == head_q);
  assign rel_result = sf_rsp_valid_i && (sf_rsp_i.op == SF_REL);

  always_comb begin
    op_o = '0;
    op_o.op = SF_REL;
    op_o.kind = issue_item.is_wl ? KIND_WR_LINE : KIND_RELEASE;
    op_o.trk = NoTrk;
    op_o.agent = issue_item.agent;
    op_o.laddr = issue_item.laddr;
  end

  always_comb begin
    tail_d  = tail_q + (RelQW + 1)'(adm_valid_i);
    issue_d = issue_q + (RelQW + 1)'((op_valid_o && op_take_i) || range_resolve);
    head_d  = head_q + (RelQW + 1)'(rel_result || range_resolve);
    count_d = tail_d - head_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
      tail_q  <= '0;
      room_q  <= 1'b0;
    end else begin
      head_q  <= head_d;
      issue_q <= issue_d;
      tail_q  <= tail_d;
      room_q  <= (count_d <= (RelQW + 1)'(RelQDepth - 2));
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      relq_q[tail_q[RelQW-1:0]] <= adm_item;
    end
  end

  assign rel_room_o = room_q;

  // APPLICATION
  logic res_valid;
  logic res_stale;
  logic res_par;
  logic refused_now;
  logic h11;
  logic res_err;
  logic res_skip;
  logic [NumAgents-1:0][NumDom-1:0] refused_q, refused_d;

  assign res_valid = rel_result || range_resolve;
  assign res_par = rel_result && sf_rsp_i.par_err;
  assign res_stale = range_resolve || (sf_rsp_i.res != SFR_APPLIED);
  assign refused_now = refused_q[AgentIdxW'(head_item.agent)][head_item.domain];
  assign h11 = head_item.is_wl && head_item.ordered && refused_now;
  assign res_err = head_item.range_err || res_stale || res_par || head_item.data_err || h11;
  assign res_skip = res_err || head_item.mask_zero;

  // MEMORY WRITES
  // Entries in application order. Issue and completion each have their own pointer.
  logic [WrEntW-1:0] mq_q[NumWrEnt];
  logic [WrEntW:0] mpush_q, missue_q, mdone_q;
  logic mpush;
  logic mload;
  logic mwr_valid_q;
  ckb_hn_mem_wr_t mwr_q;
  logic [WrEntW-1:0] missue_entry;
  logic [WrEntW-1:0] done_entry;

  assign mpush = res_valid && head_item.is_wl;
  assign missue_entry = mq_q[missue_q[WrEntW-1:0]];
  assign mload = (missue_q != mpush_q) && (!mwr_valid_q || mwr_ready_i);
  assign done_entry = mwr_done_i.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpush_q <= '0;
      missue_q <= '0;
      mdone_q <= '0;
      mwr_valid_q <= 1'b0;
    end else begin
      mpush_q  <= mpush_q + (WrEntW + 1)'(mpush);
      missue_q <= missue_q + (WrEntW + 1)'(mload);
      mdone_q  <= mdone_q + (WrEntW + 1)'(mwr_done_valid_i);
      if (mload) begin
        mwr_valid_q <= 1'b1;
      end else if (mwr_ready_i) begin
        mwr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mpush) begin
      mq_q[mpush_q[WrEntW-1:0]] <= head_item.entry;
    end
    if (mload) begin
      mwr_q.entry <= missue_entry;
      mwr_q.laddr <= ent_laddr_q[missue_entry];
      mwr_q.apar  <= ent_apar_q[missue_entry];
      mwr_q.mask  <= ent_mask_q[missue_entry];
      mwr_q.skip  <= ent_skip_q[missue_entry];
    end
  end

  assign mwr_valid_o = mwr_valid_q;
  assign mwr_o = mwr_q;

  // WRITE-ACK LISTS
  // One list per agent in admission order, which is its application order.
  logic [NumAgents-1:0][WrEntW-1:0] lhead_q, lhead_d;
  logic [NumAgents-1:0][WrEntW-1:0] ltail_q, ltail_d;
  logic [NumAgents-1:0] lvalid_q, lvalid_d;
  logic [NumAgents-1:0] ack_ready;
  logic [NumAgents-1:0] ack_drop;
  logic [NumAgents-1:0] ack_req;
  logic [NumAgents-1:0] ack_onehot;
  logic [AgentIdxW-1:0] ack_idx;
  logic ack_any;
  logic [WrEntW-1:0] ack_entry;
  logic ack_pop_drop;
  logic next_we;
  logic [WrEntW-1:0] next_at;

  for (genvar a = 0; a < NumAgents; a++) begin : g_ack_ready
    assign ack_ready[a] = lvalid_q[a] && (st_q[lhead_q[a]] == WE_ACK);
    assign ack_drop[a]  = ent_drop_q[lhead_q[a]] || down_i[a];
    assign ack_req[a]   = ack_ready[a] && (ack_drop[a] || room_i[a]);
  end

  ckb_rr_arb #(
      .N(NumAgents)
  ) u_ack_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ack_req),
      .advance_i  (ack_any),
      .gnt_o      (ack_onehot),
      .gnt_idx_o  (ack_idx),
      .gnt_valid_o(ack_any)
  );

  assign ack_entry = lhead_q[ack_idx];
  assign ack_pop_drop = ack_drop[ack_idx];
  assign ack_valid_o = ack_any && !ack_pop_drop;
  assign ack_agent_o = AgentW'(ack_idx);

  always_comb begin
    ack_o = '0;
    ack_o.op = OP_WR_ACK;
    ack_o.err = ent_err_q[ack_entry];
    ack_o.txn = ent_txn_q[ack_entry];
    ack_o.laddr = ent_laddr_q[ack_entry];
    ack_o.domain = ent_domain_q[ack_entry];
    ack_o.seq = ent_seq_q[ack_entry];
  end

  always_comb begin
    lhead_d  = lhead_q;
    ltail_d  = ltail_q;
    lvalid_d = lvalid_q;
    next_we  = 1'b0;
    next_at  = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      logic append;
      logic pop;
      append = adm_wl && (adm_i.agent == AgentW'(a));
      pop = ack_any && ack_onehot[a];
      if (!lvalid_q[a]) begin
        if (append) begin
          lhead_d[a]  = adm_entry_i;
          ltail_d[a]  = adm_entry_i;
          lvalid_d[a] = 1'b1;
        end
      end else if (pop && (lhead_q[a] == ltail_q[a])) begin
        if (append) begin
          lhead_d[a] = adm_entry_i;
          ltail_d[a] = adm_entry_i;
        end else begin
          lvalid_d[a] = 1'b0;
        end
      end else begin
        if (pop) begin
          lhead_d[a] = ent_next_q[lhead_q[a]];
        end
        if (append) begin
          ltail_d[a] = adm_entry_i;
          next_we = 1'b1;
          next_at = ltail_q[a];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lhead_q  <= '0;
      ltail_q  <= '0;
      lvalid_q <= '0;
    end else begin
      lhead_q  <= lhead_d;
      ltail_q  <= ltail_d;
      lvalid_q <= lvalid_d;
    end
  end

  // ENTRY STATE
  logic [NumWrEnt-1:0] busy_d;
  logic [WrEntW-1:0] free_entry_d;
  logic free_any_d;
  logic wr_free_q;
  logic [WrEntW-1:0] wr_free_entry_q;
  logic [NumAgents-1:0][NumDom-1:0] refuse_set;

  always_comb begin
    refuse_set = '0;
    if (res_valid && head_item.is_wl && head_item.ordered && res_err) begin
      refuse_set[AgentIdxW'(head_item.agent)][head_item.domain] = 1'b1;
    end
    if (mwr_done_valid_i && mwr_done_i.err && ent_ordered_q[done_entry]) begin
      refuse_set[AgentIdxW'(ent_agent_q[done_entry])][ent_domain_q[done_entry]] = 1'b1;
    end
    for (int unsigned a = 0; a < NumAgents; a++) begin
      refused_d[a] = down_i[a] ? '0 : (refused_q[a] | refuse_set[a]);
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumWrEnt; e++) begin
      st_d[e] = st_q[e];
      ent_err_d[e] = ent_err_q[e];
      ent_skip_d[e] = ent_skip_q[e];
      ent_drop_d[e] = ent_drop_q[e] || ((st_q[e] != WE_FREE) && down_i[AgentIdxW'(ent_agent_q[e])]);
      if (adm_wl && (adm_entry_i == WrEntW'(e))) begin
        st_d[e] = WE_REL;
        ent_err_d[e] = 1'b0;
        ent_skip_d[e] = 1'b0;
        ent_drop_d[e] = 1'b0;
      end
      if (mpush && (head_item.entry == WrEntW'(e))) begin
        st_d[e] = WE_MEM;
        ent_err_d[e] = res_err;
        ent_skip_d[e] = res_skip;
      end
      if (mwr_done_valid_i && (done_entry == WrEntW'(e))) begin
        st_d[e] = WE_ACK;
        ent_err_d[e] = ent_err_q[e] || mwr_done_i.err;
      end
      if (ack_any && (ack_entry == WrEntW'(e))) begin
        st_d[e] = WE_FREE;
      end
      busy_d[e] = (st_d[e] != WE_FREE);
    end
  end

  always_comb begin
    free_entry_d = '0;
    free_any_d   = 1'b0;
    for (int e = NumWrEnt - 1; e >= 0; e--) begin
      if (!busy_d[e]) begin
        free_entry_d = WrEntW'(e);
        free_any_d   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumWrEnt; e++) begin
        st_q[e] <= WE_FREE;
      end
      ent_err_q <= '0;
      ent_skip_q <= '0;
      ent_drop_q <= '0;
      refused_q <= '0;
      wr_free_q <= 1'b0;
      wr_free_entry_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumWrEnt; e++) begin
        st_q[e] <= st_d[e];
      end
      ent_err_q <= ent_err_d;
      ent_skip_q <= ent_skip_d;
      ent_drop_q <= ent_drop_d;
      refused_q <= refused_d;
      wr_free_q <= free_any_d;
      wr_free_entry_q <= free_entry_d;
    end
  end

  // Fields of an entry are written once, at admission
  always_ff @(posedge clk_i) begin
    if (adm_wl) begin
      ent_agent_q[adm_entry_i] <= adm_i.agent;
      ent_txn_q[adm_entry_i] <= adm_i.txn;
      ent_laddr_q[adm_entry_i] <= adm_i.laddr;
      ent_apar_q[adm_entry_i] <= adm_i.apar;
      ent_mask_q[adm_entry_i] <= adm_i.mask;
      ent_ordered_q[adm_entry_i] <= adm_i.ordered;
      ent_domain_q[adm_entry_i] <= adm_i.domain;
      ent_seq_q[adm_entry_i] <= adm_i.seq;
    end
    if (next_we) begin
      ent_next_q[next_at] <= adm_entry_i;
    end
  end

  assign wr_free_o = wr_free_q;
  assign wr_free_entry_o = wr_free_entry_q;

  // ENTRIES HELD PER AGENT
  // An entry is counted from its admission until its write-ack leaves, dropped acks included.
  logic [NumAgents-1:0][WrEntW:0] held_q, held_d;
  logic [NumAgents-1:0] held_take;
  logic [NumAgents-1:0] held_give;

  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      held_take[a] = adm_wl && (adm_i.agent == AgentW'(a));
      held_give[a] = ack_any && ack_onehot[a];
      held_d[a] = held_q[a] + (WrEntW + 1)'(held_take[a]) - (WrEntW + 1)'(held_give[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign wr_count_o = held_q;

  // LINE CHECK
  always_comb begin
    chk_block_o = 1'b0;
    for (int unsigned e = 0; e < NumWrEnt; e++) begin
      if (((st_q[e] == WE_REL) || (st_q[e] == WE_MEM)) && (ent_laddr_q[e] == chk_laddr_i)) begin
        chk_block_o = 1'b1;
      end
    end
  end

  // EVENTS
  logic stale_q;
  logic [AgentW-1:0] stale_agent_q;
  logic refuse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
      stale_agent_q <= '0;
      refuse_q <= 1'b0;
    end else begin
      stale_q <= rel_result && !res_par && !head_item.range_err && (sf_rsp_i.res == SFR_STALE);
      stale_agent_q <= head_item.agent;
      refuse_q <= res_valid && h11;
    end
  end

  assign stale_valid_o  = stale_q;
  assign stale_agent_o  = stale_agent_q;
  assign stale_event_o  = stale_q;
  assign refuse_event_o = refuse_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_relq_room, adm_valid_i |-> ((tail_q - head_q) < (RelQW + 1)'(RelQDepth)))
  `CKB_ASSERT(a_entry_free, adm_wl |-> (st_q[adm_entry_i] == WE_FREE))
  `CKB_ASSERT(a_result_issued, rel_result |-> (head_q != issue_q) && !head_item.range_err)
  `CKB_ASSERT(a_result_kind,
              rel_result |-> (sf_rsp_i.res == SFR_APPLIED) || (sf_rsp_i.res == SFR_STALE))
  `CKB_ASSERT(
      a_done_in_order,
      mwr_done_valid_i |-> (mdone_q != missue_q) && (done_entry == mq_q[mdone_q[WrEntW-1:0]]))
  `CKB_ASSERT(a_done_state, mwr_done_valid_i |-> (st_q[done_entry] == WE_MEM))
  `CKB_ASSERT(a_ack_agent, ack_any |-> (ent_agent_q[ack_entry] == ack_agent_o))
  `CKB_ASSERT_HANDSHAKE(a_mwr, mwr_valid_o, mwr_ready_i, mwr_o)
  for (genvar a = 0; a < NumAgents; a++) begin : g_held_checks
    `CKB_ASSERT(a_held_max, held_q[a] <= (WrEntW + 1)'(NumWrEnt))
    `CKB_ASSERT(a_held_release, held_give[a] |-> (held_q[a] != '0))
    `CKB_ASSERT(a_held_take, held_take[a] |-> (held_q[a] != (WrEntW + 1)'(NumWrEnt)))
  end
`ifndef SYNTHESIS
  // The registered counts against a recount of the busy entries, for the assertion only
  logic [NumAgents-1:0][WrEntW:0] held_recount;

  always_comb begin
    held_recount = '0;
    for (int unsigned e = 0; e < NumWrEnt; e++) begin
      if (st_q[e] != WE_FREE) begin
        held_recount[AgentIdxW'(ent_agent_q[e])] += (WrEntW + 1)'(1);
      end
    end
  end

  `CKB_ASSERT(a_held_recount, held_q == held_recount)
`endif
  `CKB_COVER(c_held_take_and_give, (held_take & held_give) != '0)
  `CKB_COVER(c_h11, res_valid && h11)
  `CKB_COVER(c_range_wline, range_resolve && head_item.is_wl)
  `CKB_COVER(c_ack_dropped, ack_any && ack_pop_drop)
  // verilator lint_on SYNCASYNCNET

endmodule
