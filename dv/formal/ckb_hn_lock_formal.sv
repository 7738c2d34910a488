// Proof harness of the lock unit at two agents and three lock lines, agents as assumptions.
module ckb_hn_lock_formal
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 2,
    parameter int unsigned NumLines  = 3,  // lock lines, two in one page and one in the next
    parameter int unsigned TxnBits   = 2,  // free low bits of each message's txn
    parameter int unsigned DownMin   = 2   // cycles a link-down lasts at least
) (
    input logic clk_i,

    input logic [PageNumW-1:0] lock_base_i,
    input logic [PageNumW-1:0] lock_limit_i,

    input logic                                               msg_valid_i,
    input logic [(NumAgents > 1 ? $clog2(NumAgents) : 1)-1:0] msg_agent_i,
    input logic                                               msg_unlock_i,
    input logic [                                TxnBits-1:0] msg_txn_i,
    input logic [                       $clog2(NumLines)-1:0] msg_line_i,

    input logic [NumAgents-1:0] rsp_ready_i,
    input logic [NumAgents-1:0] down_i
);

  // The window holds from the first cycle on
  logic [2*PageNumW-1:0] held, held_q;

  assign held = {lock_base_i, lock_limit_i};

  always_ff @(posedge clk_i) begin
    held_q <= held;
  end

  always_comb begin
    assume (held == held_q);
  end

  // RESET
  // Asserted in the first cycle only. The proof scripts simulate that cycle and start from the
  // state it leaves, so the reset logic folds away.
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // MESSAGES
  ckb_hn_lock_msg_t msg;
  ckb_hn_cfg_t cfg;

  always_comb begin
    msg = '0;
    msg.agent = AgentW'(msg_agent_i);
    msg.unlock = msg_unlock_i;
    msg.txn = TxnW'(msg_txn_i);
    msg.laddr = {PageNumW'(5 + (msg_line_i >> 1)), (LineAddrW - PageNumW)'(msg_line_i & 1)};

    cfg = '0;
    cfg.lock_base = lock_base_i;
    cfg.lock_limit = lock_limit_i;
  end

  // UNIT
  logic msg_ready_o;
  logic [NumAgents-1:0] rsp_valid_o, done_o;
  ckb_hn_rsp_t [NumAgents-1:0] rsp_o;
  ckb_hn_fault_t fault_o;
  logic grant_event_o, err_event_o;

  ckb_hn_lock #(
      .NumAgents(NumAgents)
  ) u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msg_valid_i  (msg_valid_i),
      .msg_i        (msg),
      .msg_ready_o  (msg_ready_o),
      .cfg_i        (cfg),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .rsp_ready_i  (rsp_ready_i),
      .down_i       (down_i),
      .done_o       (done_o),
      .fault_o      (fault_o),
      .grant_event_o(grant_event_o),
      .err_event_o  (err_event_o)
  );

  // AGENTS
  // One message per cycle from agents whose link is up, and no message from a down agent. A
  // link-down lasts at least DownMin cycles and ends only once the unit has reported it done, as
  // the agent port waits for that before it raises the acknowledge again.
  logic [3:0] down_count_q[NumAgents];
  logic [NumAgents-1:0] done_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (!rst_ni || !down_i[a]) begin
        down_count_q[a] <= '0;
      end else if (down_count_q[a] != 4'hF) begin
        down_count_q[a] <= down_count_q[a] + 1'b1;
      end
    end
    done_q <= done_o;
  end

  always_comb begin
    if (!rst_ni) begin
      assume (down_i == '0);
    end
    if (msg_valid_i) begin
      assume (32'(msg_agent_i) < NumAgents);
      assume (32'(msg_line_i) < NumLines);
      assume (!down_i[msg_agent_i]);
    end
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (rst_ni && (down_count_q[a] != '0) && !down_i[a]) begin
        assume (32'(down_count_q[a]) >= DownMin);
        assume (done_q[a]);
      end
    end
  end

  // The mutual exclusion check follows agents that unlock a lock only once its lock-grant has
  // reached them, or as a stale unlock while they have no node of it and no lock message for it
  // in flight.
`ifdef CKB_POLITE_AGENTS
  always_comb begin
    if (rst_ni) begin
      assume (!u_lock.u_props.early_unlock);
    end
  end
`endif

  // REACHABILITY
  // Each bounded proof is only as good as the states its depth reaches, so these covers run to
  // the same depth.
  logic was_down_q;  // agent 0 went down holding a node

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      was_down_q <= 1'b0;
    end else if (down_i[0] && (u_lock.u_props.node_valid_q[LocksPerAgent-1:0] != '0)) begin
      was_down_q <= 1'b1;
    end
  end

  c_node_exhausted :
  cover property (@(posedge clk_i)
      rst_ni && fault_o.valid && (fault_o.code == HFC_LOCK_ERR) && (fault_o.index == '0) &&
      (u_lock.u_props.node_valid_q[LocksPerAgent-1:0] == '1));
  c_hand_on_unlock :
  cover property (@(posedge clk_i) rst_ni && u_lock.u_props.hand_on_unlock);
  c_hand_on_down :
  cover property (@(posedge clk_i) rst_ni && u_lock.u_props.hand_on_down);
  c_grant_loose :
  cover property (@(posedge clk_i)
      rst_ni && rsp_valid_o[1] && rsp_ready_i[1] && !down_i[1] &&
      u_lock.u_props.g_answer[1].head_loose);
  c_offer_while_kept :
  cover property (@(posedge clk_i)
      rst_ni && msg_valid_i && !down_i[1] &&
      (u_lock.u_props.exp_count_q[1] > u_lock.u_props.AnswerDepth));
  c_back_up :
  cover property (@(posedge clk_i)
      rst_ni && was_down_q && !down_i[0] && rsp_valid_o[0] && rsp_ready_i[0] && !rsp_o[0].err);

endmodule
