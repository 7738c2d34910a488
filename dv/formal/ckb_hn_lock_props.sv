// Queue, hand-off, answer and link-down properties of the lock unit, bound to its ports.
module ckb_hn_lock_props
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4,
    parameter int unsigned AnswerBound = 2,  // ready cycles, ordered answer
    parameter int unsigned HandOnBound = LocksPerAgent + 3,  // ready cycles, link-down hand-on
    parameter int unsigned DoneBound = LocksPerAgent + 4,  // cycles, no other link-down work
    parameter int unsigned DoneAllBound = NumAgents * LocksPerAgent + 4,  // cycles
    parameter int unsigned KeptBound = LocksPerAgent,  // ready cycles of the agent
    parameter int unsigned TakeBound = 4,  // ready cycles of every agent
    parameter int unsigned FaultBound = 2,  // cycles
    parameter int unsigned AnswerDepth = 4,  // lock-grants each answer queue holds
    localparam int unsigned NumNodes = NumAgents * LocksPerAgent,
    localparam int unsigned ExpDepth = NumNodes + 4,
    localparam int unsigned ExpCountW = $clog2(ExpDepth + 1),
    localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             msg_valid_i,
    input ckb_hn_lock_msg_t                 msg_i,
    input logic                             msg_ready_i,
    input ckb_hn_cfg_t                      cfg_i,
    input logic             [NumAgents-1:0] rsp_valid_i,
    input ckb_hn_rsp_t      [NumAgents-1:0] rsp_i,
    input logic             [NumAgents-1:0] rsp_ready_i,
    input logic             [NumAgents-1:0] down_i,
    input logic             [NumAgents-1:0] done_i,
    input ckb_hn_fault_t                    fault_i
);

  // One clocked expression per property, so the proof front end takes it as it is. The simulator
  // gets the same check as an implication with the reset as disable clause.
`ifdef FORMAL
  `define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) !rst_ni || !(cond) || (prop));
`else
  `define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (prop)) \
    else $error("%m: %s", `"name`");
`endif

  typedef struct packed {
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic err;
    logic loose;  // handed on by a link-down, order free among these
  } exp_t;

  typedef struct packed {
    logic [AgentW-1:0] agent;
    logic range;  // HFC_RANGE, else HFC_LOCK_ERR
    logic either;  // stale unlock outside the window, either code
  } err_t;

  localparam int unsigned ErrDepth = 8;
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);

  // PIN EVENTS
  logic msg_fire;
  logic [AgentIdxW-1:0] msg_agent;
  logic [NumAgents-1:0] rsp_fire;
  logic [NumAgents-1:0] down_q, down_rise;

  assign msg_fire  = msg_valid_i && msg_ready_i;
  assign msg_agent = AgentIdxW'(msg_i.agent);
  assign rsp_fire  = rsp_valid_i & rsp_ready_i & ~down_i;
  assign down_rise = down_i & ~down_q;

  // LINK-DOWN WORK AND KEPT LOCK-GRANTS
  logic                 down_left;  // link-down work left
  logic                 down_many;  // link-down work of several agents left
  logic [NumAgents-1:0] down_work;
  logic [NumAgents-1:0] over_depth;  // owed more lock-grants than an answer queue holds

  assign down_work = down_i & ~done_i;
  assign down_left = down_work != '0;
  assign down_many = (down_work & (down_work - 1'b1)) != '0;

  // DECISION STAGE
  // The unit decides a message in the cycle after it takes it. A message whose agent's link is
  // down by then is dropped, as a flit not yet applied, and a link-down is worked off after the
  // messages taken up to the cycle it is first seen.
  localparam int unsigned DecideDelay = 1;

  logic [DecideDelay-1:0] stage_valid_q;
  ckb_hn_lock_msg_t stage_msg_q[DecideDelay];
  logic [NumAgents-1:0] stage_rise_q[DecideDelay];
  logic dec_fire;
  ckb_hn_lock_msg_t dec_msg;
  logic [AgentIdxW-1:0] dec_agent;
  logic [NumAgents-1:0] dec_rise;
  logic in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      for (int unsigned i = 0; i < DecideDelay; i++) begin
        stage_msg_q[i]  <= '0;
        stage_rise_q[i] <= '0;
      end
    end else begin
      stage_valid_q[0] <= msg_fire;
      stage_msg_q[0]   <= msg_i;
      stage_rise_q[0]  <= down_rise;
      for (int unsigned i = 1; i < DecideDelay; i++) begin
        stage_valid_q[i] <= stage_valid_q[i-1];
        stage_msg_q[i]   <= stage_msg_q[i-1];
        stage_rise_q[i]  <= stage_rise_q[i-1];
      end
    end
  end

  assign dec_msg = stage_msg_q[DecideDelay-1];
  assign dec_agent = AgentIdxW'(dec_msg.agent);
  assign dec_fire = stage_valid_q[DecideDelay-1] && !down_i[dec_agent];
  assign dec_rise = stage_rise_q[DecideDelay-1];
  assign in_window = (dec_msg.laddr[LineAddrW-1:PageW-LineOffW] >= cfg_i.lock_base) &&
      (dec_msg.laddr[LineAddrW-1:PageW-LineOffW] <= cfg_i.lock_limit);

  // REFERENCE MODEL
  // Nodes per agent as the specification describes them, with an age order over all nodes. The
  // model decides the message of the decision stage, then removes every node of an agent whose
  // link-down reached that stage. Answers are kept per agent in decision order. Every array is
  // written at constant indices, which keeps the proof's netlist small.
  logic [NumNodes-1:0] node_valid_q, node_valid_d;
  logic [NumNodes-1:0] node_holds_q, node_holds_d;
  logic [LineAddrW-1:0] node_laddr_q[NumNodes];
  logic [LineAddrW-1:0] node_laddr_d[NumNodes];
  logic [TxnW-1:0] node_txn_q[NumNodes];
  logic [TxnW-1:0] node_txn_d[NumNodes];
  logic [NumNodes-1:0] older_q[NumNodes];  // older_q[i][j]: node i arrived before node j
  logic [NumNodes-1:0] older_d[NumNodes];

  exp_t exp_q[NumAgents*ExpDepth];
  exp_t exp_d[NumAgents*ExpDepth];
  logic [ExpCountW-1:0] exp_count_q[NumAgents];
  logic [ExpCountW-1:0] exp_count_d[NumAgents];
  logic exp_over_q, exp_over_d;
  logic hand_on_unlock, hand_on_down;  // lock handed on in this cycle, for the proof's covers

  // Lock errors awaiting their fault event. An entry of an agent whose link goes down is marked
  // gone, because the unit may drop a message of that agent that it has taken but not decided.
  err_t err_q[ErrDepth];
  err_t err_d[ErrDepth];
  logic [ErrDepth-1:0] err_gone_q, err_gone_d;
  logic [ErrCountW-1:0] err_count_q, err_count_d;
  logic [ErrDepth-1:0] err_live;
  logic err_any;
  err_t err_head;

  always_comb begin
    automatic logic stop = 1'b0;
    err_head = err_q[0];
    err_any  = 1'b0;
    for (int unsigned i = 0; i < ErrDepth; i++) begin
      err_live[i] = (ErrCountW'(i) < err_count_q) && !err_gone_q[i];
      if (err_live[i] && !stop) begin
        stop = 1'b1;
        err_head = err_q[i];
        err_any = 1'b1;
      end
    end
  end

  // answer matching
  logic [NumAgents-1:0] rsp_known, rsp_match;
  logic [ExpDepth-1:0] match_at[NumAgents];  // one-hot

  always_comb begin
    for (int unsigned b = 0; b < NumAgents; b++) begin
      automatic logic run = 1'b1;
      automatic exp_t head = exp_q[b*ExpDepth];
      rsp_known[b] = (exp_count_q[b] != '0);
      rsp_match[b] = 1'b0;
      match_at[b]  = '0;
      for (int unsigned i = 0; i < ExpDepth; i++) begin
        automatic exp_t entry = exp_q[b*ExpDepth+i];
        if ((ExpCountW'(i) >= exp_count_q[b]) || ((i != 0) && !(head.loose && entry.loose))) begin
          run = 1'b0;
        end
        if (run && !rsp_match[b] && (rsp_i[b].op == OP_LOCK_GRANT) &&
            (rsp_i[b].txn == entry.txn) && (rsp_i[b].laddr == entry.laddr) &&
            (rsp_i[b].err == entry.err)) begin
          rsp_match[b]   = 1'b1;
          match_at[b][i] = 1'b1;
        end
      end
    end
  end

  // next holder of a lock: the oldest waiting node of its line
  function automatic logic [NumNodes-1:0] oldest_waiting(
      input logic [NumNodes-1:0] valid, input logic [NumNodes-1:0] holds,
      input logic [LineAddrW-1:0] laddrs[NumNodes], input logic [NumNodes-1:0] older[NumNodes],
      input logic [LineAddrW-1:0] laddr);
    logic [NumNodes-1:0] cand, pick;
    for (int unsigned j = 0; j < NumNodes; j++) begin
      cand[j] = valid[j] && !holds[j] && (laddrs[j] == laddr);
    end
    for (int unsigned j = 0; j < NumNodes; j++) begin
      pick[j] = cand[j];
      for (int unsigned i = 0; i < NumNodes; i++) begin
        if ((i != j) && cand[i] && older[i][j]) begin
          pick[j] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  // decision of the message taken
  logic [NumNodes-1:0] own, free_pick, held_pick, hand_pick;
  logic busy, waits_own, found, holds_own, lock_err;

  always_comb begin
    automatic logic [NumNodes-1:0] valid_after;
    own = '0;
    busy = 1'b0;
    waits_own = 1'b0;
    held_pick = '0;
    free_pick = '0;
    found = 1'b0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      own[n] = (n / LocksPerAgent == dec_agent);
      if (node_valid_q[n] && (node_laddr_q[n] == dec_msg.laddr)) begin
        busy = 1'b1;
        if (own[n] && !node_holds_q[n]) begin
          waits_own = 1'b1;
        end
        if (own[n] && node_holds_q[n]) begin
          held_pick[n] = 1'b1;
        end
      end
      if (own[n] && !node_valid_q[n] && !found) begin
        found = 1'b1;
        free_pick[n] = 1'b1;
      end
    end
    holds_own = (held_pick != '0);
    lock_err = !in_window || waits_own || !found;
    valid_after = node_valid_q & ~held_pick;
    hand_pick = oldest_waiting(valid_after, node_holds_q, node_laddr_q, older_q, dec_msg.laddr);
  end

  always_comb begin
    automatic logic [NumNodes-1:0] ord_push;
    automatic logic [NumNodes-1:0] loose_push;
    automatic logic [NumAgents-1:0] msg_push;
    automatic exp_t msg_entry;

    node_valid_d = node_valid_q;
    node_holds_d = node_holds_q;
    node_laddr_d = node_laddr_q;
    node_txn_d = node_txn_q;
    older_d = older_q;
    exp_d = exp_q;
    exp_count_d = exp_count_q;
    exp_over_d = exp_over_q;
    err_d = err_q;
    err_gone_d = err_gone_q;
    err_count_d = err_count_q;
    hand_on_unlock = 1'b0;
    hand_on_down = 1'b0;
    ord_push = '0;
    loose_push = '0;
    msg_push = '0;
    msg_entry = '{txn: dec_msg.txn, laddr: dec_msg.laddr, err: lock_err, loose: 1'b0};

    // answers taken at the pins
    for (int unsigned b = 0; b < NumAgents; b++) begin
      if (rsp_fire[b] && rsp_match[b]) begin
        automatic logic shift = 1'b0;
        for (int unsigned i = 0; i < ExpDepth; i++) begin
          shift = shift || match_at[b][i];
          if (shift) begin
            exp_d[b*ExpDepth+i] = (i + 1 < ExpDepth) ? exp_q[b*ExpDepth+i+1] : exp_q[b*ExpDepth+i];
          end
        end
        exp_count_d[b] = exp_count_q[b] - 1'b1;
      end
    end

    // fault events take the oldest live error, and the queue drops gone entries at its head
    if (fault_i.valid && err_any) begin
      automatic logic stop = 1'b0;
      for (int unsigned i = 0; i < ErrDepth; i++) begin
        if (err_live[i] && !stop) begin
          stop = 1'b1;
          err_gone_d[i] = 1'b1;
        end
      end
    end
    if ((err_count_q != '0) && err_gone_d[0]) begin
      for (int unsigned i = 0; i + 1 < ErrDepth; i++) begin
        err_d[i] = err_q[i+1];
        err_gone_d[i] = err_gone_d[i+1];
      end
      err_gone_d[ErrDepth-1] = 1'b0;
      err_count_d = err_count_q - 1'b1;
    end

    // message taken
    if (dec_fire) begin
      automatic err_t err_entry = '0;
      err_entry.agent = dec_msg.agent;
      if (!dec_msg.unlock) begin
        if (lock_err) begin
          msg_push[dec_agent] = 1'b1;
          err_entry.range = !in_window;
          for (int unsigned i = 0; i < ErrDepth; i++) begin
            if (ErrCountW'(i) == err_count_d) begin
              err_d[i] = err_entry;
              err_gone_d[i] = 1'b0;
            end
          end
          err_count_d = err_count_d + 1'b1;
        end else begin
          msg_push[dec_agent] = !busy;
          for (int unsigned n = 0; n < NumNodes; n++) begin
            if (free_pick[n]) begin
              node_valid_d[n] = 1'b1;
              node_holds_d[n] = !busy;
              node_laddr_d[n] = dec_msg.laddr;
              node_txn_d[n] = dec_msg.txn;
              older_d[n] = '0;
              for (int unsigned m = 0; m < NumNodes; m++) begin
                older_d[m][n] = node_valid_q[m];
              end
            end
          end
        end
      end else if (holds_own) begin
        node_valid_d = node_valid_d & ~held_pick;
        node_holds_d = (node_holds_d & ~held_pick) | hand_pick;
        ord_push = hand_pick;
        hand_on_unlock = (hand_pick != '0);
      end else begin
        err_entry.either = !in_window;
        for (int unsigned i = 0; i < ErrDepth; i++) begin
          if (ErrCountW'(i) == err_count_d) begin
            err_d[i] = err_entry;
            err_gone_d[i] = 1'b0;
          end
        end
        err_count_d = err_count_d + 1'b1;
      end
    end

    // link-down removals, after the messages taken before them
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (dec_rise[a]) begin
        automatic logic [LocksPerAgent-1:0] was_holder;
        automatic logic [NumNodes-1:0] next[LocksPerAgent];
        for (int unsigned k = 0; k < LocksPerAgent; k++) begin
          was_holder[k] = node_valid_d[a*LocksPerAgent+k] && node_holds_d[a*LocksPerAgent+k];
          node_valid_d[a*LocksPerAgent+k] = 1'b0;
          node_holds_d[a*LocksPerAgent+k] = 1'b0;
        end
        // a holds each lock once, so the hand-ons of its nodes are independent
        for (int unsigned k = 0; k < LocksPerAgent; k++) begin
          next[k] = oldest_waiting(node_valid_d, node_holds_d, node_laddr_d, older_d,
                                   node_laddr_d[a*LocksPerAgent+k]);
        end
        for (int unsigned k = 0; k < LocksPerAgent; k++) begin
          if (was_holder[k]) begin
            node_holds_d = node_holds_d | next[k];
            loose_push   = loose_push | next[k];
            hand_on_down = hand_on_down || (next[k] != '0);
          end
        end
      end
    end

    // pushes per agent: the message's own answer or its unlock's hand-on, then link-down hand-ons
    for (int unsigned b = 0; b < NumAgents; b++) begin
      automatic logic push = msg_push[b];
      automatic exp_t entry = msg_entry;
      for (int unsigned k = 0; k < LocksPerAgent; k++) begin
        if (ord_push[b*LocksPerAgent+k]) begin
          push = 1'b1;
          entry = '{
              txn: node_txn_d[b*LocksPerAgent+k],
              laddr: node_laddr_d[b*LocksPerAgent+k],
              err: 1'b0,
              loose: 1'b0
          };
        end
      end
      if (push && !down_i[b]) begin
        for (int unsigned i = 0; i < ExpDepth; i++) begin
          if (ExpCountW'(i) == exp_count_d[b]) begin
            exp_d[b*ExpDepth+i] = entry;
          end
        end
        exp_count_d[b] = exp_count_d[b] + 1'b1;
      end
      for (int unsigned k = 0; k < LocksPerAgent; k++) begin
        if (loose_push[b*LocksPerAgent+k] && !down_i[b]) begin
          for (int unsigned i = 0; i < ExpDepth; i++) begin
            if (ExpCountW'(i) == exp_count_d[b]) begin
              exp_d[b*ExpDepth+i] = '{
                  txn: node_txn_d[b*LocksPerAgent+k],
                  laddr: node_laddr_d[b*LocksPerAgent+k],
                  err: 1'b0,
                  loose: 1'b1
              };
            end
          end
          exp_count_d[b] = exp_count_d[b] + 1'b1;
        end
      end
    end

    // a down agent's answers are dropped, and its errors may be
    for (int unsigned b = 0; b < NumAgents; b++) begin
      if (down_i[b]) begin
        exp_count_d[b] = '0;
        for (int unsigned i = 0; i < ErrDepth; i++) begin
          if (err_d[i].agent == AgentW'(b)) begin
            err_gone_d[i] = 1'b1;
          end
        end
      end
    end

    for (int unsigned b = 0; b < NumAgents; b++) begin
      if (exp_count_d[b] > ExpCountW'(ExpDepth)) begin
        exp_over_d = 1'b1;
      end
    end
    if (err_count_d > ErrCountW'(ErrDepth)) begin
      exp_over_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= '0;
      node_holds_q <= '0;
      exp_over_q <= 1'b0;
      err_count_q <= '0;
      err_gone_q <= '0;
      down_q <= '0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        node_laddr_q[n] <= '0;
        node_txn_q[n] <= '0;
        older_q[n] <= '0;
      end
      for (int unsigned b = 0; b < NumAgents; b++) begin
        exp_count_q[b] <= '0;
      end
      for (int unsigned i = 0; i < NumAgents * ExpDepth; i++) begin
        exp_q[i] <= '0;
      end
      for (int unsigned i = 0; i < ErrDepth; i++) begin
        err_q[i] <= '0;
      end
    end else begin
      node_valid_q <= node_valid_d;
      node_holds_q <= node_holds_d;
      node_laddr_q <= node_laddr_d;
      node_txn_q <= node_txn_d;
      older_q <= older_d;
      exp_q <= exp_d;
      exp_count_q <= exp_count_d;
      exp_over_q <= exp_over_d;
      err_q <= err_d;
      err_gone_q <= err_gone_d;
      err_count_q <= err_count_d;
      down_q <= down_i;
    end
  end

  for (genvar b = 0; b < NumAgents; b++) begin : g_over
    assign over_depth[b] = !down_i[b] && (exp_count_q[b] > ExpCountW'(AnswerDepth));
  end

  // ANSWERS
  // Every lock-grant taken at the pins is one the model expects, in decision order, except that
  // the hand-ons of link-downs may come in any order among themselves. The removals of all down
  // agents share one per cycle, so a hand-on does not count the cycles in which several agents
  // have link-down work left, which p_done_all_bound limits.
  for (genvar b = 0; b < NumAgents; b++) begin : g_answer
    logic [7:0] wait_q;
    logic [2:0] quiet_q;
    logic head_loose;

    assign head_loose = exp_q[b*ExpDepth].loose;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q  <= '0;
        quiet_q <= '0;
      end else begin
        if ((exp_count_q[b] == '0) || rsp_fire[b] || down_i[b]) begin
          wait_q <= '0;
        end else if (rsp_ready_i[b] && !(head_loose && down_many) && (wait_q != 8'hFF)) begin
          wait_q <= wait_q + 1'b1;
        end
        quiet_q <= down_i[b] ? ((quiet_q == 3'h7) ? quiet_q : quiet_q + 1'b1) : '0;
      end
    end

    `CKB_PROP(p_answer_known, rsp_fire[b], rsp_known[b])
    `CKB_PROP(p_answer_order, rsp_fire[b], rsp_match[b])
    `CKB_PROP(p_answer_bound, !head_loose, wait_q < 8'(AnswerBound))
    `CKB_PROP(p_hand_on_bound, head_loose, wait_q < 8'(HandOnBound))
    `CKB_PROP(p_answer_none_down, quiet_q >= 3'd2, !rsp_valid_i[b])

    // An agent owed more lock-grants than its answer queue holds has one kept in the unit, and no
    // lock message is taken while it is kept.
    `CKB_PROP(p_kept_stop, msg_fire, !over_depth[b])

    // Each ready cycle of the agent without link-down work takes one of its lock-grants, so the
    // agent is owed no more than its queue holds within KeptBound such cycles.
    logic [7:0] kept_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kept_wait_q <= '0;
      end else if (!over_depth[b]) begin
        kept_wait_q <= '0;
      end else if (rsp_ready_i[b] && !down_left && (kept_wait_q != 8'hFF)) begin
        kept_wait_q <= kept_wait_q + 1'b1;
      end
    end

    `CKB_PROP(p_kept_bound, over_depth[b], kept_wait_q < 8'(KeptBound))

    // a lock-grant offered stays until taken, unless the agent's link goes down
    logic held_q;
    ckb_hn_rsp_t rsp_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
        rsp_q  <= '0;
      end else begin
        held_q <= rsp_valid_i[b] && !rsp_ready_i[b] && !down_i[b];
        rsp_q  <= rsp_i[b];
      end
    end

    `CKB_PROP(p_answer_hold, held_q && !down_i[b], rsp_valid_i[b] && (rsp_i[b] == rsp_q))
  end

  `CKB_PROP(p_model_room, 1'b1, !exp_over_q)

  // MUTUAL EXCLUSION AT THE PINS
  // Locks held per agent as the lock-grants and unlocks at the pins show them. An unlock that the
  // pins cannot place (the agent neither holds the lock there nor is free of any node or lock
  // message for it) ends the check until reset, because the hold seen at the pins may then be
  // behind the unit's.
  logic [LineAddrW-1:0] pin_laddr_q[NumNodes];
  logic [NumNodes-1:0] pin_valid_q;
  logic early_unlock_q;
  logic early_unlock;
  logic [NumAgents-1:0] grant_shared;

  always_comb begin
    automatic logic model_has = 1'b0;
    automatic logic pin_holds = 1'b0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if ((n / LocksPerAgent == msg_agent) && node_valid_q[n] &&
          (node_laddr_q[n] == msg_i.laddr)) begin
        model_has = 1'b1;
      end
      if ((n / LocksPerAgent == msg_agent) && pin_valid_q[n] &&
          (pin_laddr_q[n] == msg_i.laddr)) begin
        pin_holds = 1'b1;
      end
    end
    for (int unsigned i = 0; i < DecideDelay; i++) begin
      if (stage_valid_q[i] && (stage_msg_q[i].agent == msg_i.agent) &&
          (stage_msg_q[i].laddr == msg_i.laddr)) begin
        model_has = 1'b1;
      end
    end
    early_unlock = msg_fire && msg_i.unlock && model_has && !pin_holds;

    for (int unsigned b = 0; b < NumAgents; b++) begin
      grant_shared[b] = 1'b0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (pin_valid_q[n] && (pin_laddr_q[n] == rsp_i[b].laddr)) begin
          grant_shared[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= '0;
      early_unlock_q <= 1'b0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        pin_laddr_q[n] <= '0;
      end
    end else begin
      automatic logic [NumNodes-1:0] valid = pin_valid_q;
      if (early_unlock) begin
        early_unlock_q <= 1'b1;
      end
      if (msg_fire && msg_i.unlock) begin
        for (int unsigned n = 0; n < NumNodes; n++) begin
          if ((n / LocksPerAgent == msg_agent) && (pin_laddr_q[n] == msg_i.laddr)) begin
            valid[n] = 1'b0;
          end
        end
      end
      for (int unsigned b = 0; b < NumAgents; b++) begin
        automatic logic placed = 1'b0;
        if (rsp_fire[b] && !rsp_i[b].err) begin
          for (int unsigned k = 0; k < LocksPerAgent; k++) begin
            if (!placed && !valid[b*LocksPerAgent+k]) begin
              placed = 1'b1;
              valid[b*LocksPerAgent+k] = 1'b1;
              pin_laddr_q[b*LocksPerAgent+k] <= rsp_i[b].laddr;
            end
          end
        end
        if (down_i[b]) begin
          for (int unsigned k = 0; k < LocksPerAgent; k++) begin
            valid[b*LocksPerAgent+k] = 1'b0;
          end
        end
      end
      pin_valid_q <= valid;
    end
  end

  for (genvar b = 0; b < NumAgents; b++) begin : g_mutex
    `CKB_PROP(p_mutex, rsp_fire[b] && !rsp_i[b].err && !early_unlock_q, !grant_shared[b])
  end

  // LINK-DOWN DONE
  // Done is a register. It is high for an agent whose link was up in the cycle before, and for a
  // down agent within a bound, whatever the agents do with their lock-grants. The nodes of all
  // down agents are removed one per cycle, so a link-down waits for the others' removals. Its own
  // bound counts the cycles without other link-down work, and all its cycles stay within the
  // removals of every node.
  logic rst_q;
  logic [7:0] done_wait_q[NumAgents];
  logic [7:0] done_all_q[NumAgents];
  logic [NumAgents-1:0] down_other;  // another agent's link-down work left

  for (genvar a = 0; a < NumAgents; a++) begin : g_down_other
    assign down_other[a] = (down_work & ~(NumAgents'(1) << a)) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q <= 1'b0;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        done_wait_q[a] <= '0;
        done_all_q[a]  <= '0;
      end
    end else begin
      rst_q <= 1'b1;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (!down_i[a] || done_i[a]) begin
          done_wait_q[a] <= '0;
          done_all_q[a]  <= '0;
        end else begin
          if (!down_other[a] && (done_wait_q[a] != 8'hFF)) begin
            done_wait_q[a] <= done_wait_q[a] + 1'b1;
          end
          if (done_all_q[a] != 8'hFF) begin
            done_all_q[a] <= done_all_q[a] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_done
    `CKB_PROP(p_done_up, rst_q && !down_q[a], done_i[a])
    `CKB_PROP(p_done_bound, down_i[a], done_wait_q[a] < 8'(DoneBound))
    `CKB_PROP(p_done_all_bound, down_i[a], done_all_q[a] < 8'(DoneAllBound))
  end

  // PROGRESS OF MESSAGES
  // A message waits only while an answer queue is short of room, a link-down is being worked off or
  // a lock-grant is kept. The last is bounded by p_kept_bound, and a kept lock-grant left once its
  // agent is owed no more than its queue holds counts against this bound.
  logic [7:0] take_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_wait_q <= '0;
    end else if (!msg_valid_i || msg_ready_i) begin
      take_wait_q <= '0;
    end else if ((rsp_ready_i == '1) && !down_left && (over_depth == '0) &&
                 (take_wait_q != 8'hFF)) begin
      take_wait_q <= take_wait_q + 1'b1;
    end
  end

  `CKB_PROP(p_take_bound, 1'b1, take_wait_q < 8'(TakeBound))

  // FAULTS
  // Every lock error is logged once, in decision order, with its code and the agent as index
  logic [7:0] fault_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_wait_q <= '0;
    end else if (!err_any || fault_i.valid) begin
      fault_wait_q <= '0;
    end else if (fault_wait_q != 8'hFF) begin
      fault_wait_q <= fault_wait_q + 1'b1;
    end
  end

  logic fault_down;  // fault of an agent whose link is going down, which may have been dropped

  always_comb begin
    fault_down = 1'b0;
    for (int unsigned b = 0; b < NumAgents; b++) begin
      if ((fault_i.index == 8'(b)) && (down_i[b] || down_q[b])) begin
        fault_down = 1'b1;
      end
    end
  end

  logic fault_match;

  assign fault_match = (fault_i.index == 8'(err_head.agent)) &&
      ((fault_i.code == (err_head.range ? HFC_RANGE : HFC_LOCK_ERR)) ||
       (err_head.either && (fault_i.code == HFC_RANGE)));

  `CKB_PROP(p_fault_known, fault_i.valid && !fault_down, err_any)
  `CKB_PROP(p_fault_code, fault_i.valid && !fault_down && err_any, fault_match)
  `CKB_PROP(p_fault_bound, 1'b1, fault_wait_q < 8'(FaultBound))

  `undef CKB_PROP

endmodule

bind ckb_hn_lock ckb_hn_lock_props #(
    .NumAgents(NumAgents)
) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .msg_valid_i(msg_valid_i),
    .msg_i      (msg_i),
    .msg_ready_i(msg_ready_o),
    .cfg_i      (cfg_i),
    .rsp_valid_i(rsp_valid_o),
    .rsp_i      (rsp_o),
    .rsp_ready_i(rsp_ready_i),
    .down_i     (down_i),
    .done_i     (done_o),
    .fault_i    (fault_o)
);
