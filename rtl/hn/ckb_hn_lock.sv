// Hardware-queued locks: lock nodes in flops, arrival-order queues per lock, hand-off and link-down.
module ckb_hn_lock
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // MESSAGES
    input  logic             msg_valid_i,
    input  ckb_hn_lock_msg_t msg_i,
    output logic             msg_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_cfg_t      cfg_i,        // lock window only
    // verilator lint_on UNUSEDSIGNAL

    // LOCK-GRANTS
    output logic        [NumAgents-1:0] rsp_valid_o,
    output ckb_hn_rsp_t [NumAgents-1:0] rsp_o,
    input  logic        [NumAgents-1:0] rsp_ready_i,

    // LINK-DOWN
    input  logic [NumAgents-1:0] down_i,
    output logic [NumAgents-1:0] done_o,

    // FAULTS AND COUNTERS
    output ckb_hn_fault_t fault_o,        // HFC_LOCK_ERR or HFC_RANGE (agent as index)
    output logic          grant_event_o,
    output logic          err_event_o
);

  localparam int unsigned NumNodes = NumAgents * LocksPerAgent;
  localparam int unsigned NodeW = $clog2(NumNodes);
  localparam int unsigned SlotW = $clog2(LocksPerAgent);
  localparam int unsigned AnsDepth = 4;
  localparam int unsigned AnsCntW = $clog2(AnsDepth + 1);

  typedef struct packed {
    logic                 err;
    logic [TxnW-1:0]      txn;
    logic [LineAddrW-1:0] laddr;
  } ans_t;

  // Index of the node marked in a vector with at most one bit set
  function automatic logic [NodeW-1:0] node_index(input logic [NumNodes-1:0] onehot);
    logic [NodeW-1:0] index;
    index = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (onehot[n]) begin
        index = index | NodeW'(n);
      end
    end
    return index;
  endfunction

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  logic [MaxAgents-1:0] down_all;

  assign down_all = MaxAgents'(down_i);

  // LOCK NODES
  // Node n belongs to agent n / LocksPerAgent. The nodes of one lock form a list in arrival
  // order: the holder first, each node pointing to the next, and the last marked as the tail.
  logic [NumNodes-1:0] node_valid_q, node_valid_d;
  logic [NumNodes-1:0] node_held_q, node_held_d;
  logic [NumNodes-1:0] node_tail_q, node_tail_d;
  logic [NumNodes-1:0] node_kept_q, node_kept_d;  // holds the lock, lock-grant not yet queued
  logic [    NodeW-1:0] node_next_q [NumNodes];
  logic [    NodeW-1:0] node_next_d [NumNodes];
  logic [LineAddrW-1:0] node_laddr_q[NumNodes];
  logic [     TxnW-1:0] node_txn_q  [NumNodes];
  logic [ NumNodes-1:0] node_down;

  for (genvar n = 0; n < NumNodes; n++) begin : g_node_down
    assign node_down[n] = down_i[n/LocksPerAgent];
  end

  // Pointers decoded straight from the registers, so a hand-off selects its heir and the heir's
  // agent with an AND-OR instead of a multiplexer behind a multiplexer.
  logic [ NumNodes-1:0] next_node [NumNodes];  // node that node n points to
  logic [NumAgents-1:0] next_agent[NumNodes];  // agent of that node

  for (genvar n = 0; n < NumNodes; n++) begin : g_next
    for (genvar m = 0; m < NumNodes; m++) begin : g_node
      assign next_node[n][m] = (node_next_q[n] == NodeW'(m));
    end
    for (genvar a = 0; a < NumAgents; a++) begin : g_agent
      assign next_agent[n][a] = (AgentW'(node_next_q[n] >> SlotW) == AgentW'(a));
    end
  end

  // New node written by the decision stage
  logic                 alloc;
  logic [ NumNodes-1:0] alloc_sel;
  logic [LineAddrW-1:0] alloc_laddr;
  logic [     TxnW-1:0] alloc_txn;

  always_ff @(posedge clk_i) begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (alloc && alloc_sel[n]) begin
        node_laddr_q[n] <= alloc_laddr;
        node_txn_q[n]   <= alloc_txn;
      end
    end
  end

  // STAGE 0: COMPARE
  // Every node's address is compared with the new message. A node written by the decision stage
  // in the same cycle is compared with the address it takes.
  logic                            msg_take;
  logic                            msg_valid_q;
  ckb_hn_lock_msg_t                msg_q;
  logic             [NumNodes-1:0] match_q;
  logic                            in_window_q;
  logic             [PageNumW-1:0] msg_page;
  logic                            ready_q;

  assign msg_ready_o = ready_q;
  assign msg_take = msg_valid_i && msg_ready_o;
  assign msg_page = msg_i.laddr[LineAddrW-1-:PageNumW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
    end else begin
      msg_valid_q <= msg_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_take) begin
      msg_q <= msg_i;
      in_window_q <= (msg_page >= cfg_i.lock_base) && (msg_page <= cfg_i.lock_limit);
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (alloc && alloc_sel[n]) begin
          match_q[n] <= (alloc_laddr == msg_i.laddr);
        end else begin
          match_q[n] <= (node_laddr_q[n] == msg_i.laddr);
        end
      end
    end
  end

  // LINK-DOWN REMOVAL
  // The nodes of agents whose link is down are removed one per cycle, in cycles without a
  // message, lowest node first. The next candidate is chosen a cycle ahead and kept one-hot.
  logic                 rm_valid_q;
  logic [ NumNodes-1:0] rm_sel_q;  // zero while no removal is pending
  logic [    NodeW-1:0] rm_idx;
  logic                 rm_go;
  logic                 rm_hands;  // hands a lock to an agent whose link is up
  logic                 rm_keeps;
  logic [NumAgents-1:0] rm_heir;  // agent of the node behind the one removed
  logic [NumAgents-1:0] rm_keep_to;
  logic [NumAgents-1:0] ans_space_q;
  logic [MaxAgents-1:0] space_all;
  logic [ NumNodes-1:0] rm_cand;
  logic [ NumNodes-1:0] rm_first;
  logic                 rm_found;
  logic                 rm_node_valid;
  logic                 rm_node_held;
  logic                 rm_node_tail;
  logic [    NodeW-1:0] rm_next;
  logic [LineAddrW-1:0] rm_laddr;

  assign rm_cand  = node_valid_q & node_down & ~rm_sel_q;
  assign rm_first = rm_cand & (~rm_cand + 1'b1);
  assign rm_found = |rm_cand;
  assign rm_idx   = node_index(rm_sel_q);

  // removed node's fields
  always_comb begin
    rm_next  = '0;
    rm_laddr = '0;
    rm_heir  = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (rm_sel_q[n]) begin
        rm_next  = rm_next | node_next_q[n];
        rm_laddr = rm_laddr | node_laddr_q[n];
        rm_heir  = rm_heir | next_agent[n];
      end
    end
  end

  assign rm_node_valid = |(rm_sel_q & node_valid_q);
  assign rm_node_held  = |(rm_sel_q & node_held_q);
  assign rm_node_tail  = |(rm_sel_q & node_tail_q);
  assign rm_go = rm_valid_q && !msg_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rm_valid_q <= 1'b0;
      rm_sel_q   <= '0;
    end else if (!rm_valid_q || rm_go) begin
      rm_valid_q <= rm_found;
      rm_sel_q   <= rm_first;
    end
  end

  // KEPT LOCK-GRANTS
  // A kept lock-grant enters its agent's answer queue in a cycle without a decided message or a
  // removal that hands a lock to that agent, once the register of that queue's room allows it,
  // lowest node of the agent first. The queues of several agents take theirs in the same cycle.
  // Its agent's link going down drops it.
  logic [ NumNodes-1:0] node_space;
  logic [ NumNodes-1:0] kept_ready;
  logic [ NumNodes-1:0] kept_first;  // lowest ready node of each agent
  logic [ NumNodes-1:0] kept_pick;
  logic [NumAgents-1:0] kept_go;
  logic                 kept_any;

  for (genvar n = 0; n < NumNodes; n++) begin : g_node_space
    assign node_space[n] = ans_space_q[n/LocksPerAgent];
  end

  assign kept_ready = node_kept_q & node_space & ~node_down;
  assign kept_any   = |node_kept_q;

  for (genvar a = 0; a < NumAgents; a++) begin : g_kept
    logic [LocksPerAgent-1:0] ready;
    logic                     slot;  // no decision pushes to this agent

    assign slot = !msg_valid_q && !rm_heir[a];
    assign ready = kept_ready[a*LocksPerAgent+:LocksPerAgent];
    assign kept_first[a*LocksPerAgent+:LocksPerAgent] = ready & (~ready + 1'b1);
    assign kept_pick[a*LocksPerAgent+:LocksPerAgent] =
        slot ? kept_first[a*LocksPerAgent+:LocksPerAgent] : '0;
    assign kept_go[a] = slot && (|ready);
  end

  // STAGE 1: DECIDE
  logic [  AgentW-1:0] msg_agent;
  logic                msg_live;
  logic [NumNodes-1:0] own;
  logic [NumNodes-1:0] live;
  logic [NumNodes-1:0] free_own;
  logic [NumNodes-1:0] free_first;
  logic                has_free;
  logic [   NodeW-1:0] free_idx;
  logic                any_node;
  logic                waits;
  logic [NumNodes-1:0] held_own;
  logic                holds;
  logic [   NodeW-1:0] held_idx;
  logic [   NodeW-1:0] tail_idx;
  logic                rm_live;
  logic [NumNodes-1:0] pred;
  logic                pred_found;
  logic                unlock_live;

  logic [ NumNodes-1:0] hand_sel;  // holder that hands its lock on
  logic [ NumNodes-1:0] heir_node;  // node that takes the lock
  logic [NumAgents-1:0] heir_agent;
  logic [     TxnW-1:0] heir_txn;

  // answers of this cycle, at most one
  logic                 lock_answer;
  logic [NumAgents-1:0] ans_to;
  logic                 ans_valid;
  logic [   AgentW-1:0] ans_agent;
  ans_t                 ans;
  logic                 lock_err;
  logic                 stale;

  assign msg_agent = msg_q.agent;
  assign msg_live  = msg_valid_q && !down_all[msg_agent];
  assign rm_live   = rm_go && rm_node_valid;
  assign unlock_live = msg_live && msg_q.unlock;

  for (genvar n = 0; n < NumNodes; n++) begin : g_own
    assign own[n] = (msg_agent == AgentW'(n / LocksPerAgent));
  end

  assign live = match_q & node_valid_q;
  assign free_own = own & ~node_valid_q;
  assign held_own = live & own & node_held_q;
  assign any_node = |live;
  assign waits = |(live & own & ~node_held_q);
  assign holds = |held_own;
  assign has_free = |free_own;

  // first free node of the sender, by slot
  always_comb begin
    for (int unsigned n = 0; n < NumNodes; n++) begin
      free_first[n] = own[n] && !node_valid_q[n];
      for (int unsigned k = n - n % LocksPerAgent; k < n; k++) begin
        free_first[n] = free_first[n] && node_valid_q[k];
      end
    end
  end

  assign free_idx   = node_index(free_first);
  assign held_idx   = node_index(held_own);
  assign tail_idx   = node_index(live & node_tail_q);
  assign pred_found = |pred;

  // the node that points to the node being removed
  for (genvar n = 0; n < NumNodes; n++) begin : g_pred
    assign pred[n] = node_valid_q[n] && !node_tail_q[n] && (|(next_node[n] & rm_sel_q));
  end

  // HAND-OFF
  // An unlock and a removal never meet in one cycle, so one heir serves both.
  assign hand_sel = ((unlock_live ? held_own : '0) | (rm_go ? rm_sel_q : '0)) &
      node_valid_q & node_held_q & ~node_tail_q;

  always_comb begin
    heir_node  = '0;
    heir_agent = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (hand_sel[n]) begin
        heir_node  = heir_node | next_node[n];
        heir_agent = heir_agent | next_agent[n];
      end
    end
  end

  always_comb begin
    heir_txn = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (heir_node[n]) begin
        heir_txn = heir_txn | node_txn_q[n];
      end
    end
  end

  // A removal never waits for room. A hand-off to an agent whose answer queue is full keeps its
  // lock-grant with the new holder instead.
  assign space_all = MaxAgents'(ans_space_q);
  assign rm_hands = !msg_valid_q && (|(heir_agent & ~down_i));
  assign rm_keep_to = msg_valid_q ? '0 : (heir_agent & ~down_i & ~ans_space_q);
  assign rm_keeps = |rm_keep_to;

  // ANSWERS
  // Each queue's push is decided from its own terms, so no agent number is compared late.
  assign lock_err = msg_live && !msg_q.unlock && (!in_window_q || waits || !has_free);
  assign lock_answer = msg_live && !msg_q.unlock && (lock_err || !any_node);
  assign stale = unlock_live && !holds;

  for (genvar a = 0; a < NumAgents; a++) begin : g_ans_to
    assign ans_to[a] = (lock_answer && (msg_agent == AgentW'(a))) ||
        (heir_agent[a] && !down_i[a] && (msg_valid_q || ans_space_q[a]));
  end

  always_comb begin
    ans_agent = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (ans_to[a]) begin
        ans_agent = ans_agent | AgentW'(a);
      end
    end
  end

  assign ans_valid = |ans_to;
  assign ans.err   = lock_err;
  assign ans.txn   = (msg_valid_q && !msg_q.unlock) ? msg_q.txn : heir_txn;
  assign ans.laddr = msg_valid_q ? msg_q.laddr : rm_laddr;

  // NODE UPDATE
  always_comb begin
    node_valid_d = node_valid_q;
    node_held_d  = node_held_q;
    node_tail_d  = node_tail_q;
    node_kept_d  = node_kept_q & ~node_down & ~kept_pick;
    node_next_d  = node_next_q;
    alloc        = 1'b0;
    alloc_sel    = free_first;
    alloc_laddr  = msg_q.laddr;
    alloc_txn    = msg_q.txn;

    if (msg_live && !msg_q.unlock) begin
      // LOCK
      if (!lock_err) begin
        alloc = 1'b1;
        node_valid_d[free_idx] = 1'b1;
        node_held_d[free_idx] = !any_node;
        node_tail_d[free_idx] = 1'b1;
        if (any_node) begin
          node_tail_d[tail_idx] = 1'b0;
          node_next_d[tail_idx] = free_idx;
        end
      end
    end else if (msg_live) begin
      // UNLOCK
      node_valid_d = node_valid_d & ~held_own;
      node_held_d  = node_held_d | heir_node;
    end else if (rm_live) begin
      // REMOVAL
      node_valid_d = node_valid_d & ~rm_sel_q;
      if (rm_node_held) begin
        node_held_d = node_held_d | heir_node;
        node_kept_d = (node_kept_d & ~heir_node) | (rm_keeps ? heir_node : '0);
      end else if (pred_found) begin
        for (int unsigned n = 0; n < NumNodes; n++) begin
          if (pred[n]) begin
            node_next_d[n] = rm_next;
            node_tail_d[n] = rm_node_tail;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= '0;
      node_held_q  <= '0;
      node_tail_q  <= '0;
      node_kept_q  <= '0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        node_next_q[n] <= '0;
      end
    end else begin
      node_valid_q <= node_valid_d;
      node_held_q  <= node_held_d;
      node_tail_q  <= node_tail_d;
      node_kept_q  <= node_kept_d;
      node_next_q  <= node_next_d;
    end
  end

  // ANSWER QUEUES
  // A queue per agent keeps one slow agent from holding up the others' lock-grants.
  logic [NumAgents-1:0] ans_push;
  logic [NumAgents-1:0] ans_pop;
  logic [NumAgents-1:0] ans_room;
  logic [NumAgents-1:0] ans_space;
  logic [NumAgents-1:0] ans_push_ready;
  logic [NumAgents-1:0] ans_ready;
  logic [  AnsCntW-1:0] ans_count      [NumAgents];
  ans_t                 ans_head       [NumAgents];

  for (genvar a = 0; a < NumAgents; a++) begin : g_ans
    logic [     TxnW-1:0] kept_txn;
    logic [LineAddrW-1:0] kept_laddr;
    ans_t                 push_data;

    always_comb begin
      kept_txn   = '0;
      kept_laddr = '0;
      for (int unsigned k = 0; k < LocksPerAgent; k++) begin
        if (kept_first[a*LocksPerAgent+k]) begin
          kept_txn   = kept_txn | node_txn_q[a*LocksPerAgent+k];
          kept_laddr = kept_laddr | node_laddr_q[a*LocksPerAgent+k];
        end
      end
    end

    assign ans_push[a] = ans_to[a] || kept_go[a];
    assign push_data   = kept_go[a] ? ans_t'{err: 1'b0, txn: kept_txn, laddr: kept_laddr} : ans;

    ckb_fifo #(
        .Width($bits(ans_t)),
        .Depth(AnsDepth)
    ) u_ans (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (down_i[a]),
        .push_valid_i(ans_push[a]),
        .push_ready_o(ans_push_ready[a]),
        .push_data_i (push_data),
        .pop_valid_o (ans_ready[a]),
        .pop_ready_i (ans_pop[a]),
        .pop_data_o  (ans_head[a]),
        .count_o     (ans_count[a])
    );

    assign rsp_valid_o[a] = ans_ready[a] && !down_i[a];
    assign ans_pop[a] = rsp_valid_o[a] && rsp_ready_i[a];
    assign rsp_o[a] = '{
            op: OP_LOCK_GRANT,
            err: ans_head[a].err,
            txn: ans_head[a].txn,
            laddr: ans_head[a].laddr,
            domain: '0,
            seq: '0
        };

    // A message taken now is decided next cycle, behind the message being decided now, and both
    // may answer this agent. The limits on the next count are compared on the present count for
    // each value of the pop, so the push only picks one of two results.
    logic room_push, room_hold;
    logic space_push, space_hold;

    assign room_push  = ans_count[a] <= AnsCntW'(AnsDepth - 3 + 32'(ans_pop[a]));
    assign room_hold  = ans_count[a] <= AnsCntW'(AnsDepth - 2 + 32'(ans_pop[a]));
    assign space_push = ans_count[a] <= AnsCntW'(AnsDepth - 2 + 32'(ans_pop[a]));
    assign space_hold = ans_count[a] <= AnsCntW'(AnsDepth - 1 + 32'(ans_pop[a]));
    assign ans_room[a]  = down_i[a] || (ans_push[a] ? room_push : room_hold);
    assign ans_space[a] = down_i[a] || (ans_push[a] ? space_push : space_hold);
  end

  // MESSAGE READY
  // Messages stop while link-down work is left, so removals are not held off by a stream of them,
  // and while a lock-grant is kept, so it enters its queue ahead of every later message.
  logic down_work;

  assign down_work = rm_found || (rm_valid_q && !rm_go) || rm_keeps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      ans_space_q <= '0;
    end else begin
      ready_q     <= run_q && (&ans_room) && !down_work && !kept_any;
      ans_space_q <= ans_space;
    end
  end

  // LINK-DOWN DONE
  logic [NumAgents-1:0] done_q;
  logic [NumAgents-1:0] agent_has_node;

  for (genvar a = 0; a < NumAgents; a++) begin : g_done
    assign agent_has_node[a] = |node_valid_q[a*LocksPerAgent+:LocksPerAgent];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        done_q[a] <= !down_i[a] || (!agent_has_node[a] &&
            !(|rm_sel_q[a*LocksPerAgent+:LocksPerAgent]));
      end
    end
  end

  assign done_o = done_q;

  // EVENTS
  // A lock outside the window is logged as a range error and counted with the lock errors. A kept
  // lock-grant is counted when it is kept.
  logic          grant_event_q;
  logic          err_event_q;
  ckb_hn_fault_t fault_q;
  ckb_hn_fault_e fault_code;

  assign fault_code = (lock_err && !in_window_q) ? HFC_RANGE : HFC_LOCK_ERR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_event_q <= 1'b0;
      err_event_q   <= 1'b0;
      fault_q       <= '0;
    end else begin
      grant_event_q <= (ans_valid && !ans.err) || rm_keeps;
      err_event_q <= lock_err || stale;
      fault_q <= '{
          valid: lock_err || stale,
          code: fault_code,
          index: 8'(msg_agent),
          default: '0
      };
    end
  end

  assign grant_event_o = grant_event_q;
  assign err_event_o   = err_event_q;
  assign fault_o       = fault_q;

  // LIST CHECKS
  logic [NumNodes-1:0] pred_count_bad;
  logic                held_twice;

  always_comb begin
    held_twice = 1'b0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      int unsigned preds;
      preds = 0;
      for (int unsigned m = 0; m < NumNodes; m++) begin
        if (node_valid_q[m] && !node_tail_q[m] && (node_next_q[m] == NodeW'(n))) begin
          preds++;
        end
        if ((m > n) && node_valid_q[m] && node_valid_q[n] && node_held_q[m] && node_held_q[n] &&
            (node_laddr_q[m] == node_laddr_q[n])) begin
          held_twice = 1'b1;
        end
      end
      pred_count_bad[n] = node_valid_q[n] && (preds != (node_held_q[n] ? 0 : 1));
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_agents_range, (NumAgents >= 1) && (NumAgents <= MaxAgents))
  `CKB_ASSERT(a_slots_pow2, LocksPerAgent == (1 << SlotW))
  `CKB_ASSERT_HANDSHAKE(a_msg, msg_valid_i, msg_ready_o, msg_i)
  `CKB_ASSERT(a_msg_agent, msg_take |-> (32'(msg_i.agent) < NumAgents))
  `CKB_ASSERT(a_ans_room, ((ans_push & ~down_i) & ~ans_push_ready) == '0)
  `CKB_ASSERT(a_rm_alone, !(msg_live && rm_live))
  `CKB_ASSERT(a_rm_no_msg, rm_valid_q |-> !msg_ready_o)
  `CKB_ASSERT(a_rm_answer_room, rm_live && ans_valid |-> space_all[ans_agent])
  `CKB_ASSERT(a_kept_answer_room, (kept_go & ~ans_space_q) == '0)
  `CKB_ASSERT(a_kept_holds, (node_kept_q & ~(node_valid_q & node_held_q)) == '0)
  `CKB_ASSERT(a_kept_no_msg, kept_any |-> !msg_ready_o)
  `CKB_ASSERT(a_one_holder, !held_twice)
  `CKB_ASSERT(a_list_links, pred_count_bad == '0)
  `CKB_ASSERT(a_tail_unique, msg_live && !msg_q.unlock && any_node |-> $onehot(live & node_tail_q))
  `CKB_ASSERT(a_holder_unique, msg_live && msg_q.unlock |-> $onehot0(held_own))
  `CKB_ASSERT(a_pred_unique, rm_live |-> $onehot0(pred))
  `CKB_ASSERT(
      a_next_same_lock,
      msg_live && msg_q.unlock && holds && !node_tail_q[held_idx] |-> match_q[node_next_q[held_idx]])
  `CKB_COVER(c_grant_free, msg_live && !msg_q.unlock && !lock_err && !any_node)
  `CKB_COVER(c_queued, msg_live && !msg_q.unlock && !lock_err && any_node)
  `CKB_COVER(c_handoff, msg_live && msg_q.unlock && ans_valid)
  `CKB_COVER(c_relock_behind_own, msg_live && !msg_q.unlock && !lock_err && holds)
  `CKB_COVER(c_stale, stale)
  `CKB_COVER(c_no_node, msg_live && !msg_q.unlock && in_window_q && !waits && !has_free)
  `CKB_COVER(c_remove_holder, rm_live && node_held_q[rm_idx] && !node_tail_q[rm_idx])
  `CKB_COVER(c_remove_waiter, rm_live && !node_held_q[rm_idx])
  `CKB_COVER(c_grant_kept, rm_keeps)
  `CKB_COVER(c_kept_dropped, (node_kept_q & node_down) != '0)
  `CKB_COVER(c_kept_side_by_side, (kept_go & (kept_go - 1'b1)) != '0)
  `CKB_COVER(c_remove_beside_full, rm_live && !rm_hands && !(&ans_space_q))
  `CKB_COVER(c_ready_low_for_room, run_q && !down_work && !(&ans_room))
  // verilator lint_on SYNCASYNCNET

  for (genvar a = 0; a < NumAgents; a++) begin : g_ans_assert
    `CKB_ASSERT(a_rsp_hold,
                (rsp_valid_o[a] && !rsp_ready_i[a] && !down_i[a]) |=> (rsp_valid_o[a] || down_i[a]))
    `CKB_ASSERT(a_no_rsp_down, down_i[a] |-> !rsp_valid_o[a])
    `CKB_ASSERT(a_kept_alone, kept_go[a] |-> !(ans_valid && (ans_agent == AgentW'(a))))
  end

endmodule
