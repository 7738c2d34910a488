// Unit testbench of the lock unit against a model of the lock queues.
`timescale 1ns / 1ps

module tb_hn_lock;
  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  localparam int NA = 4;
  localparam int NumLocks = 10;
  localparam int NumWindowLocks = 8;  // locks 8 and 9 lie just outside the window
  localparam int LineW = LineAddrW - PageNumW;
  localparam int AnsDepth = 4;  // answer queue entries per agent
  localparam int NearlyFull = AnsDepth - 1;
  localparam int GrantLatency = 2;  // compared, then decided into the answer queue
  localparam int DoneSlack = 3;  // removals wait behind at most two decided messages
  localparam int FaultDelay = 3;
  localparam logic [PageNumW-1:0] WindowBase = PageNumW'(32'h0000_0340);
  localparam int unsigned ErrorLimit = 200;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic msg_valid;
  ckb_hn_lock_msg_t msg;
  logic msg_ready;
  ckb_hn_cfg_t cfg;
  logic [NA-1:0] rsp_valid;
  ckb_hn_rsp_t [NA-1:0] rsp;
  logic [NA-1:0] rsp_ready;
  logic [NA-1:0] down;
  logic [NA-1:0] done;
  ckb_hn_fault_t fault;
  logic grant_event;
  logic err_event;

  ckb_hn_lock #(
      .NumAgents(NA)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .msg_valid_i  (msg_valid),
      .msg_i        (msg),
      .msg_ready_o  (msg_ready),
      .cfg_i        (cfg),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .down_i       (down),
      .done_o       (done),
      .fault_o      (fault),
      .grant_event_o(grant_event),
      .err_event_o  (err_event)
  );

  // CLOCK
  initial clk = 1'b0;
  always #1 clk = !clk;

  int cyc;  // cycles sampled so far
  int errors;
  int cov[string];
  string test_name;

  function automatic bit chance(int pct);
    return (int'($urandom_range(99)) < pct);
  endfunction

  function automatic int rand_in(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Each failure is printed at once and counted. The run raises a single $error after its
  // summary line, so the summary is there on every simulator.
  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR [%0d] %s", cyc, text);
  endfunction

  function automatic void count(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  function automatic int seen(string name);
    return cov.exists(name) ? cov[name] : 0;
  endfunction

  // ERROR LIMIT
  // A badly broken unit ends the run at the limit instead of writing errors to the end.
  initial begin
    wait (errors >= ErrorLimit);
    $display("hn_lock %s: 0 passed, 1 failed (stopped at %0d errors)", test_name, errors);
    $fatal(1, "hn_lock %s stopped at the error limit", test_name);
  end

  // LOCK LINES
  // The window is two pages. Locks 0 to 3 sit on its first and last lines, 4 and 5 share a line
  // offset in different pages.
  logic [LineAddrW-1:0] lock_addr[NumLocks];

  function automatic logic [LineAddrW-1:0] line_of(logic [PageNumW-1:0] page, int line);
    return {page, LineW'(line)};
  endfunction

  initial begin
    lock_addr[0] = line_of(WindowBase, 0);
    lock_addr[1] = line_of(WindowBase, 63);
    lock_addr[2] = line_of(WindowBase + 1, 0);
    lock_addr[3] = line_of(WindowBase + 1, 63);
    lock_addr[4] = line_of(WindowBase, 17);
    lock_addr[5] = line_of(WindowBase + 1, 17);
    lock_addr[6] = line_of(WindowBase, 40);
    lock_addr[7] = line_of(WindowBase + 1, 2);
    lock_addr[8] = line_of(WindowBase - 1, 63);
    lock_addr[9] = line_of(WindowBase + 2, 0);
  end

  function automatic int lock_index(logic [LineAddrW-1:0] laddr);
    for (int l = 0; l < NumLocks; l++) begin
      if (lock_addr[l] == laddr) return l;
    end
    return -1;
  endfunction

  function automatic bit in_window(logic [LineAddrW-1:0] laddr);
    logic [PageNumW-1:0] page;
    page = laddr[LineAddrW-1-:PageNumW];
    return (page >= cfg.lock_base) && (page <= cfg.lock_limit);
  endfunction

  function automatic void set_window(logic [PageNumW-1:0] base, logic [PageNumW-1:0] limit);
    cfg.lock_base  = base;
    cfg.lock_limit = limit;
  endfunction

  // LOCK QUEUE MODEL
  // Each lock's queue in arrival order, the holder first. The nodes of a link-down are removed at
  // once, and answers that the unit may send later than the model decides them are marked loose.
  typedef struct {
    int agent;
    logic [TxnW-1:0] txn;
  } node_t;

  typedef struct {
    logic [TxnW-1:0] txn;
    logic [LineAddrW-1:0] laddr;
    logic err;
    bit loose;
    int taken_at;  // cycle its message was taken, or -1 for a hand-off by link-down
  } answer_t;

  typedef struct {
    ckb_hn_fault_e code;
    int agent;
    int decided_at;
  } fault_exp_t;

  node_t lockq[NumLocks][$];
  answer_t expect_q[NA][$];
  fault_exp_t fault_q[$];
  int model_errors;
  int model_grants;
  int seen_errors;
  int seen_grants;
  int seen_faults;
  // A hand-off by link-down that the model gave to an agent whose own link then went down may
  // never have been made by the unit, so it may be missing from the grant events.
  int grant_slack;

  function automatic int nodes_of(int agent);
    int total = 0;
    for (int l = 0; l < NumLocks; l++) begin
      for (int i = 0; i < lockq[l].size(); i++) begin
        if (lockq[l][i].agent == agent) total++;
      end
    end
    return total;
  endfunction

  function automatic bit waits_in(int agent, int l);
    for (int i = 1; i < lockq[l].size(); i++) begin
      if (lockq[l][i].agent == agent) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit holds(int agent, int l);
    return (lockq[l].size() != 0) && (lockq[l][0].agent == agent);
  endfunction

  // SAMPLED STATE OF THE CYCLE
  logic [NA-1:0] last_down;  // down in the cycle before
  int since_reset;
  int down_at[NA];  // first cycle of the current link-down
  int down_nodes[NA];  // nodes the agent held when its link went down
  bit done_seen[NA];  // done rose since the link went down
  int done_delay_max;
  int done_delay_min;
  bit busy;  // link-down work may be left in the unit
  bit taken_last;  // a message was taken in the cycle before
  bit st1_valid;
  ckb_hn_lock_msg_t st1;
  int st1_at;
  bit st1_dup;

  function automatic void add_answer(int agent, logic [TxnW-1:0] txn, logic [LineAddrW-1:0] laddr,
                                     logic err, bit loose, int taken_at);
    answer_t ans;
    ans.txn = txn;
    ans.laddr = laddr;
    ans.err = err;
    ans.loose = loose || busy;
    ans.taken_at = taken_at;
    expect_q[agent].push_back(ans);
    if (!err) model_grants++;
  endfunction

  function automatic void add_fault(ckb_hn_fault_e code, int agent);
    fault_exp_t f;
    f.code = code;
    f.agent = agent;
    f.decided_at = cyc;
    fault_q.push_back(f);
    model_errors++;
  endfunction

  function automatic void decide(ckb_hn_lock_msg_t m, int taken_at);
    int agent;
    int l;
    agent = int'(m.agent);
    l = lock_index(m.laddr);
    if (agent >= NA) begin
      fail($sformatf("message of agent %0d taken", agent));
      return;
    end
    if (down[agent]) begin
      count("dropped_down");
      return;
    end
    if (l < 0) begin
      fail("message for a line outside the bench's lock table");
      return;
    end
    if (!m.unlock) begin
      bit windowed;
      bit waiting;
      bit full;
      windowed = in_window(m.laddr);
      waiting  = waits_in(agent, l);
      full     = nodes_of(agent) >= LocksPerAgent;
      if (!windowed || waiting || full) begin
        add_answer(agent, m.txn, m.laddr, 1'b1, 1'b0, taken_at);
        add_fault(windowed ? HFC_LOCK_ERR : HFC_RANGE, agent);
        if (!windowed) count("err_range");
        else if (waiting) count("err_waits");
        else count("err_full");
      end else begin
        node_t node;
        node.agent = agent;
        node.txn   = m.txn;
        if (lockq[l].size() == 0) begin
          add_answer(agent, m.txn, m.laddr, 1'b0, 1'b0, taken_at);
          count("grant_free");
        end else if (holds(agent, l)) begin
          count("relock");
        end else begin
          count("queued");
        end
        lockq[l].push_back(node);
      end
    end else if (holds(agent, l)) begin
      void'(lockq[l].pop_front());
      if (lockq[l].size() != 0) begin
        add_answer(lockq[l][0].agent, lockq[l][0].txn, m.laddr, 1'b0, 1'b0, taken_at);
        count(lockq[l][0].agent == agent ? "handoff_own" : "handoff");
      end else begin
        count("unlock_free");
      end
    end else begin
      add_fault(HFC_LOCK_ERR, agent);
      count("stale");
    end
  endfunction

  // Every node of a down agent leaves its queue. A lock whose holder left goes to the first node
  // left, whose agent is up.
  function automatic void remove_down();
    for (int l = 0; l < NumLocks; l++) begin
      node_t kept[$];
      bit head_gone;
      if (lockq[l].size() == 0) continue;
      head_gone = down[lockq[l][0].agent];
      for (int i = 0; i < lockq[l].size(); i++) begin
        if (!down[lockq[l][i].agent]) kept.push_back(lockq[l][i]);
        else if (i != 0) count("remove_waiter");
      end
      lockq[l] = kept;
      if (head_gone) begin
        count("remove_holder");
        if (kept.size() != 0) begin
          add_answer(kept[0].agent, kept[0].txn, lock_addr[l], 1'b0, 1'b1, -1);
          count("remove_handoff");
        end
      end
    end
  endfunction

  // AGENTS' VIEW
  // What each agent knows from its own messages and the answers it took.
  int view_pending[NA][NumLocks];
  int view_held[NA][NumLocks];
  logic [TxnW-1:0] next_txn[NA];
  int answered[NA][256];  // 0 none, 1 lock-grant, 2 error answer
  int answered_at[NA][256];
  int delivered[NA];
  bit latency_check;
  int latency_min;
  int latency_max;
  int latency_count;

  function automatic void clear_view(int agent);
    for (int l = 0; l < NumLocks; l++) begin
      view_pending[agent][l] = 0;
      view_held[agent][l] = 0;
    end
  endfunction

  function automatic void take_answer(int agent, ckb_hn_rsp_t r);
    int hit;
    int l;
    hit = -1;
    if (r.op != OP_LOCK_GRANT) fail($sformatf("agent %0d answer with opcode %0d", agent, r.op));
    for (int i = 0; i < expect_q[agent].size(); i++) begin
      if ((expect_q[agent][i].txn == r.txn) && (expect_q[agent][i].laddr == r.laddr) &&
          (expect_q[agent][i].err == r.err)) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      fail($sformatf(
           "unexpected answer to agent %0d: txn %0d line %h err %0d", agent, r.txn, r.laddr, r.err
           ));
      return;
    end
    if (!expect_q[agent][hit].loose) begin
      for (int i = 0; i < hit; i++) begin
        if (!expect_q[agent][i].loose) begin
          fail($sformatf(
               "answer to agent %0d txn %0d overtook txn %0d", agent, r.txn, expect_q[agent][i].txn
               ));
          break;
        end
      end
      if (latency_check && (expect_q[agent][hit].taken_at >= 0)) begin
        int latency;
        latency = cyc - expect_q[agent][hit].taken_at;
        latency_count++;
        if (latency > latency_max) latency_max = latency;
        if (latency < latency_min) latency_min = latency;
        if (latency != GrantLatency)
          fail($sformatf(
               "answer to agent %0d txn %0d %0d cycles after its message was taken",
               agent,
               r.txn,
               latency
               ));
      end
    end
    expect_q[agent].delete(hit);
    delivered[agent]++;
    answered[agent][r.txn] = r.err ? 2 : 1;
    answered_at[agent][r.txn] = cyc;
    l = lock_index(r.laddr);
    if (l >= 0) begin
      if (view_pending[agent][l] > 0) view_pending[agent][l]--;
      if (!r.err) view_held[agent][l]++;
    end
  endfunction

  function automatic void clear_model();
    for (int l = 0; l < NumLocks; l++) lockq[l].delete();
    for (int a = 0; a < NA; a++) begin
      expect_q[a].delete();
      clear_view(a);
      done_seen[a] = 1'b1;
      down_at[a] = -1;
      down_nodes[a] = 0;
    end
    fault_q.delete();
    model_errors = 0;
    model_grants = 0;
    seen_errors = 0;
    seen_grants = 0;
    seen_faults = 0;
    grant_slack = 0;
    st1_valid = 1'b0;
    taken_last = 1'b0;
    busy = 1'b0;
  endfunction

  // CHECKS OF ONE CYCLE
  function automatic void check_reset_outputs();
    if (rsp_valid != '0) fail($sformatf("rsp_valid %b in reset", rsp_valid));
    if (done != '0) fail($sformatf("done %b in reset", done));
    if (fault.valid) fail("fault in reset");
    if (grant_event) fail("grant event in reset");
    if (err_event) fail("error event in reset");
    if (msg_ready) fail("message taken in reset");
  endfunction

  function automatic void check_events();
    if (fault.valid) begin
      seen_faults++;
      if (fault_q.size() == 0) begin
        fail($sformatf("fault code %0d index %0d without a lock error", fault.code, fault.index));
      end else begin
        fault_exp_t f;
        f = fault_q.pop_front();
        if ((fault.code != f.code) || (int'(fault.index) != f.agent))
          fail($sformatf(
               "fault code %0d index %0d, expected code %0d index %0d",
               fault.code,
               fault.index,
               f.code,
               f.agent
               ));
      end
    end
    if ((fault_q.size() != 0) && (cyc - fault_q[0].decided_at > FaultDelay))
      fail($sformatf(
           "no fault for the lock error of agent %0d decided in cycle %0d",
           fault_q[0].agent,
           fault_q[0].decided_at
           ));
    if (err_event) begin
      seen_errors++;
      if (seen_errors > model_errors) fail("error event without a lock error");
    end
    if (grant_event) begin
      seen_grants++;
      if (seen_grants > model_grants) fail("grant event without a lock-grant");
    end
  endfunction

  // An agent's answer queue may stop the messages of every agent once it is nearly full.
  int stall_cycles;

  function automatic void check_ready(logic [NA-1:0] was_down);
    int most;
    bit quiet;
    if (since_reset < 4) return;
    if (msg_valid && !msg_ready) stall_cycles++;
    quiet = 1'b1;
    for (int a = 0; a < NA; a++) begin
      if (was_down[a] && !done[a]) quiet = 1'b0;
    end
    if (msg_ready || !quiet) return;
    most = 0;
    for (int a = 0; a < NA; a++) begin
      if (expect_q[a].size() > most) most = expect_q[a].size();
    end
    if (most < NearlyFull)
      fail($sformatf("msg_ready low while every answer queue holds %0d answers or fewer", most));
    else if (msg_valid) count("stall_room");
  endfunction

  // The unit's answer queue holds AnsDepth lock-grants, so an agent that is owed more has one kept
  // in the unit, and no lock message may be taken meanwhile.
  function automatic void check_kept_stop();
    for (int a = 0; a < NA; a++) begin
      if (!down[a] && (expect_q[a].size() > AnsDepth)) begin
        count("kept");
        break;
      end
    end
    if (!(msg_valid && msg_ready)) return;
    for (int a = 0; a < NA; a++) begin
      if (!down[a] && (expect_q[a].size() > AnsDepth)) begin
        fail($sformatf(
             "lock message taken while agent %0d is owed %0d lock-grants", a, expect_q[a].size()));
        break;
      end
    end
  endfunction

  function automatic void take_answers();
    for (int a = 0; a < NA; a++) begin
      if (!rsp_valid[a]) continue;
      if (down[a]) fail($sformatf("answer to agent %0d while its link is down", a));
      else if (rsp_ready[a]) take_answer(a, rsp[a]);
    end
  endfunction

  // Random links may take a second agent down while the first one's nodes are removed, and the
  // removals of both then share the cycles.
  function automatic int done_limit(int agent);
    if (random_on) return max_down * (LocksPerAgent + DoneSlack) + 1;
    return down_nodes[agent] + 1 + DoneSlack;
  endfunction

  function automatic void check_done(logic [NA-1:0] was_down, bit bound_check);
    for (int a = 0; a < NA; a++) begin
      if (!was_down[a]) begin
        if (!done[a]) fail($sformatf("done of agent %0d low after a cycle with its link up", a));
      end else if (down_at[a] == cyc - 1) begin
        if (done[a] != (down_nodes[a] == 0))
          fail($sformatf(
               "done of agent %0d is %0d after its link went down holding %0d nodes",
               a,
               done[a],
               down_nodes[a]
               ));
        done_seen[a] = done[a];
      end else if (!done_seen[a]) begin
        if (done[a]) begin
          int delay;
          delay = cyc - down_at[a];
          done_seen[a] = 1'b1;
          count("done_rise");
          if (delay > done_delay_max) done_delay_max = delay;
          if (delay < done_delay_min) done_delay_min = delay;
          if (delay < down_nodes[a] + 1)
            fail($sformatf(
                 "done of agent %0d %0d cycles after link-down with %0d nodes",
                 a,
                 delay,
                 down_nodes[a]
                 ));
          if (bound_check && (delay > done_limit(a)))
            fail($sformatf(
                 "done of agent %0d took %0d cycles for %0d nodes", a, delay, down_nodes[a]));
        end
      end else if (!done[a]) begin
        fail($sformatf("done of agent %0d fell while its link stayed down", a));
      end
    end
  endfunction

  // No message is taken while removals run, one cycle after the link went down.
  function automatic void check_taken_in_removal(logic [NA-1:0] was_down);
    if (!taken_last) return;
    for (int a = 0; a < NA; a++) begin
      if (was_down[a] && (down_at[a] >= 0) && (down_at[a] <= cyc - 2) && !done[a]) begin
        fail($sformatf(
             "message taken in cycle %0d while the nodes of agent %0d were removed", cyc - 1, a));
      end
    end
  endfunction

  function automatic void apply_downs(logic [NA-1:0] was_down);
    logic [NA-1:0] rose;
    rose = down & ~was_down;
    if (rose == '0) return;
    for (int a = 0; a < NA; a++) begin
      if (!rose[a]) continue;
      down_at[a] = cyc;
      down_nodes[a] = nodes_of(a);
      done_seen[a] = 1'b0;
      for (int i = 0; i < expect_q[a].size(); i++) begin
        if (expect_q[a][i].loose && !expect_q[a][i].err) grant_slack++;
      end
      expect_q[a].delete();
      clear_view(a);
      count("link_down");
    end
    busy = 1'b1;
    remove_down();
  endfunction

  // BENCH CONTROLS, changed by the tests between clock edges
  int ready_pct[NA];
  logic [NA-1:0] down_want;
  bit reset_want;
  bit done_bound_check;
  ckb_hn_lock_msg_t send_q[$];

  // random traffic
  bit random_on;
  bit random_stop;  // only unlocks of held locks
  int msg_pct;
  int unlock_pct;
  int stale_pct;
  int range_pct;
  int dup_pct;
  int locks_used;
  int down_permille;
  int max_down;
  int down_min;
  int down_max;
  int ready_period;
  int up_after[NA];
  bit offer_dup;
  int next_ready_change;

  function automatic void pick_ready();
    for (int a = 0; a < NA; a++) begin
      int mode;
      mode = int'($urandom_range(5));
      case (mode)
        0: ready_pct[a] = 0;
        1: ready_pct[a] = 20;
        2: ready_pct[a] = 50;
        default: ready_pct[a] = 100;
      endcase
    end
  endfunction

  function automatic bit offer_from(int agent);
    return (msg_valid && (int'(msg.agent) == agent)) || (st1_valid && (int'(st1.agent) == agent));
  endfunction

  function automatic void random_links();
    int count_down;
    count_down = 0;
    for (int a = 0; a < NA; a++) begin
      if (down_want[a]) count_down++;
    end
    for (int a = 0; a < NA; a++) begin
      if (down_want[a] && down[a] && done_seen[a] && (cyc >= up_after[a]) && !offer_from(a)) begin
        down_want[a] = 1'b0;
      end
    end
    if (random_stop || (count_down >= max_down)) return;
    if ((msg_valid && offer_dup) || (st1_valid && st1_dup)) return;
    if (int'($urandom_range(999)) < down_permille) begin
      int a;
      a = int'($urandom_range(NA - 1));
      if (!down_want[a] && !down[a]) begin
        down_want[a] = 1'b1;
        up_after[a]  = cyc + rand_in(down_min, down_max);
      end
    end
  endfunction

  function automatic bit new_message(int agent, bit unlock, int l, output ckb_hn_lock_msg_t m);
    m.agent = AgentW'(agent);
    m.unlock = unlock;
    m.txn = next_txn[agent];
    m.laddr = lock_addr[l];
    next_txn[agent]++;
    answered[agent][m.txn] = 0;
    if (!unlock) view_pending[agent][l]++;
    else if (view_held[agent][l] > 0) view_held[agent][l]--;
    return 1'b1;
  endfunction

  // One message of a random agent. A second lock while the agent waits for that lock is only
  // sent while every link is up, because while a holder's removal is pending it may be taken as
  // an error or as a relock.
  function automatic bit random_message(output ckb_hn_lock_msg_t m, output bit dup);
    int agent;
    int pick;
    int held[$];
    int idle[$];
    int waiting[$];
    int nodes;
    bit all_up;
    dup   = 1'b0;
    nodes = 0;
    agent = int'($urandom_range(NA - 1));
    if (down[agent] || down_want[agent]) return 1'b0;
    all_up = (down == '0) && (down_want == '0) && !busy;
    for (int l = 0; l < NumLocks; l++) begin
      nodes += view_pending[agent][l] + view_held[agent][l];
      if (view_held[agent][l] > 0) held.push_back(l);
      if (l < locks_used) begin
        if (view_pending[agent][l] > 0) waiting.push_back(l);
        else idle.push_back(l);
      end
    end
    pick = int'($urandom_range(99));
    // an agent with every node in use mostly waits
    if ((nodes >= LocksPerAgent) && chance(85)) pick = 0;
    if ((held.size() != 0) && (random_stop || pick < unlock_pct)) begin
      return new_message(agent, 1'b1, held[$urandom_range(held.size()-1)], m);
    end
    if (random_stop || ((nodes >= LocksPerAgent) && (pick == 0))) return 1'b0;
    pick = int'($urandom_range(99));
    if (pick < stale_pct) begin
      int l;
      l = int'($urandom_range(NumLocks - 1));
      if ((view_pending[agent][l] != 0) || (view_held[agent][l] != 0)) return 1'b0;
      return new_message(agent, 1'b1, l, m);
    end
    if (pick < stale_pct + range_pct) begin
      return new_message(agent, 1'b0, NumWindowLocks + int'($urandom_range(1)), m);
    end
    if ((pick < stale_pct + range_pct + dup_pct) && all_up && (waiting.size() != 0)) begin
      dup = 1'b1;
      return new_message(agent, 1'b0, waiting[$urandom_range(waiting.size()-1)], m);
    end
    if (idle.size() == 0) return 1'b0;
    return new_message(agent, 1'b0, idle[$urandom_range(idle.size()-1)], m);
  endfunction

  // DRIVE
  // Values of the next cycle, given with nonblocking assignments after the cycle is checked.
  function automatic void drive();
    logic next_valid;
    ckb_hn_lock_msg_t next_msg;
    bit next_dup;
    if (random_on) begin
      random_links();
      if (cyc >= next_ready_change) begin
        next_ready_change = cyc + ready_period;
        if (random_stop) begin
          for (int a = 0; a < NA; a++) ready_pct[a] = 100;
        end else begin
          pick_ready();
        end
      end
    end
    rst_n <= !reset_want;
    down  <= down_want;
    for (int a = 0; a < NA; a++) rsp_ready[a] <= chance(ready_pct[a]);
    next_valid = 1'b0;
    next_msg   = msg;
    next_dup   = 1'b0;
    if (reset_want || !rst_n) begin
      send_q.delete();
    end else if (msg_valid && !msg_ready) begin
      next_valid = 1'b1;
      next_dup   = offer_dup;
    end else if (random_on) begin
      if (chance(msg_pct)) next_valid = random_message(next_msg, next_dup);
    end else begin
      // messages of an agent whose link is down are discarded before the unit
      while ((send_q.size() != 0) && down_want[send_q[0].agent]) begin
        void'(send_q.pop_front());
        count("discarded_down");
      end
      if (send_q.size() != 0) begin
        next_valid = 1'b1;
        next_msg   = send_q.pop_front();
      end
    end
    msg_valid <= next_valid;
    msg <= next_msg;
    offer_dup = next_dup;
  endfunction

  // CYCLE
  always @(posedge clk) begin
    logic [NA-1:0] was_down;
    cyc++;
    was_down  = last_down;
    last_down = down;
    if (!rst_n) begin
      check_reset_outputs();
      clear_model();
      since_reset = 0;
    end else begin
      since_reset++;
      if (since_reset == 1) begin
        // nothing clocked since reset
        check_reset_outputs();
        for (int a = 0; a < NA; a++) begin
          if (down[a]) down_at[a] = cyc;
        end
      end else begin
        check_events();
        check_ready(was_down);
        take_answers();
        check_kept_stop();
        check_done(was_down, done_bound_check);
        check_taken_in_removal(was_down);
        apply_downs(was_down);
        if (st1_valid) decide(st1, st1_at);
        busy = 1'b0;
        for (int a = 0; a < NA; a++) begin
          if (down[a] && !done_seen[a]) busy = 1'b1;
        end
      end
      taken_last = msg_valid && msg_ready;
      st1_valid = taken_last;
      st1 = msg;
      st1_at = cyc;
      st1_dup = offer_dup;
    end
    drive();
  end

  // TEST HELPERS
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [TxnW-1:0] send(int agent, bit unlock, int l);
    ckb_hn_lock_msg_t m;
    void'(new_message(agent, unlock, l, m));
    send_q.push_back(m);
    return m.txn;
  endfunction

  task automatic wait_answer(int agent, logic [TxnW-1:0] txn, int want);
    int limit;
    limit = 400;
    while ((answered[agent][txn] == 0) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (answered[agent][txn] == 0) fail($sformatf("agent %0d txn %0d never answered", agent, txn));
    else if (answered[agent][txn] != want)
      fail($sformatf(
           "agent %0d txn %0d answered %s",
           agent,
           txn,
           (want == 1) ? "with an error" : "without an error"
           ));
  endtask

  task automatic expect_none(int agent, logic [TxnW-1:0] txn);
    if (answered[agent][txn] != 0) fail($sformatf("agent %0d txn %0d answered early", agent, txn));
  endtask

  function automatic bit quiet();
    if ((send_q.size() != 0) || msg_valid || st1_valid || busy) return 1'b0;
    if (fault_q.size() != 0) return 1'b0;
    for (int a = 0; a < NA; a++) begin
      if ((ready_pct[a] != 0) && (expect_q[a].size() != 0)) return 1'b0;
      if (down[a] != down_want[a]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic settle();
    int limit;
    limit = 3000;
    while (!quiet() && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("the unit did not settle within 3000 cycles");
    cycles(6);
  endtask

  task automatic link_down(int agent);
    down_want[agent] = 1'b1;
  endtask

  task automatic wait_done(int agent);
    int limit;
    limit = 400;
    cycles(2);
    while (!(down[agent] && done_seen[agent]) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail($sformatf("done of agent %0d never rose after link-down", agent));
  endtask

  task automatic link_up(int agent);
    wait_done(agent);
    down_want[agent] = 1'b0;
    cycles(2);
  endtask

  // The agent stops taking answers, and range errors fill its answer queue with n of them
  logic [TxnW-1:0] held_answers[$];

  task automatic hold_answers(int agent, int n);
    int limit;
    ready_pct[agent] = 0;
    held_answers.delete();
    cycles(2);
    for (int k = 0; k < n; k++) held_answers.push_back(send(agent, 0, NumWindowLocks));
    limit = 40;
    while ((expect_q[agent].size() < n) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    cycles(4);
    if (expect_q[agent].size() != n)
      fail($sformatf("agent %0d holds %0d answers, %0d wanted", agent, expect_q[agent].size(), n));
  endtask

  task automatic release_answers(int agent);
    ready_pct[agent] = 100;
    foreach (held_answers[k]) wait_answer(agent, held_answers[k], 2);
    held_answers.delete();
  endtask

  task automatic reset_unit(int hold);
    reset_want = 1'b1;
    cycles(hold);
    reset_want = 1'b0;
    cycles(2);
  endtask

  function automatic void need(string name, int at_least);
    if (seen(name) < at_least)
      fail($sformatf("case %s reached %0d times, %0d needed", name, seen(name), at_least));
  endfunction

  // TESTS
  task automatic test_reset();
    logic [TxnW-1:0] txn[8];
    // link of agent 2 down through reset and after, so its done rises with no node
    down_want[2] = 1'b1;
    reset_unit(6);
    cycles(20);
    down_want[2] = 1'b0;
    cycles(4);
    // queues and a waiting answer, then reset in mid-traffic
    txn[0] = send(0, 0, 0);
    txn[1] = send(1, 0, 0);
    txn[2] = send(0, 0, 1);
    txn[3] = send(3, 0, 2);
    settle();
    ready_pct[3] = 0;
    txn[4] = send(3, 0, 3);
    txn[5] = send(2, 0, 1);
    cycles(8);
    link_down(1);
    cycles(1);
    reset_unit(3);
    ready_pct[3] = 100;
    down_want[1] = 1'b0;
    cycles(30);
    // every lock is free after reset
    txn[0] = send(1, 0, 0);
    txn[1] = send(2, 0, 1);
    txn[2] = send(3, 0, 2);
    txn[3] = send(2, 1, 3);
    txn[4] = send(0, 0, 3);
    settle();
    if ((answered[1][txn[0]] != 1) || (answered[2][txn[1]] != 1) || (answered[3][txn[2]] != 1) ||
        (answered[0][txn[4]] != 1))
      fail("a lock held before reset was not free after it");
    // reset with asynchronous assertion in mid-cycle
    txn[0] = send(0, 0, 4);
    txn[1] = send(1, 0, 4);
    cycles(1);
    #0.5 rst_n = 1'b0;
    reset_unit(2);
    cycles(10);
    txn[1] = send(1, 0, 4);
    settle();
    if (answered[1][txn[1]] != 1) fail("lock after an asynchronous reset not granted at once");
    need("stale", 1);
  endtask

  task automatic test_free();
    logic [TxnW-1:0] txn;
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a < NA; a++) begin
        txn = send(a, 0, (a + 2 * round) % NumWindowLocks);
        wait_answer(a, txn, 1);
      end
      for (int a = 0; a < NA; a++) void'(send(a, 1, (a + 2 * round) % NumWindowLocks));
      settle();
    end
    // back-to-back locks of free locks, each agent on every lock in turn
    for (int l = 0; l < NumWindowLocks; l++) void'(send(l % NA, 0, l));
    settle();
    for (int l = 0; l < NumWindowLocks; l++) void'(send(l % NA, 1, l));
    settle();
    need("grant_free", 20);
  endtask

  task automatic test_latency();
    logic [TxnW-1:0] txn[2];
    latency_check = 1'b1;
    for (int k = 0; k < 16; k++) begin
      int a;
      int b;
      int l;
      a = k % NA;
      b = (k + 1) % NA;
      l = k % NumWindowLocks;
      txn[0] = send(a, 0, l);
      settle();
      txn[1] = send(b, 0, l);
      settle();
      void'(send(a, 1, l));
      settle();
      void'(send(b, 1, l));
      void'(send(a, 0, NumWindowLocks + (k % 2)));
      settle();
      cycles(k % 3);
    end
    latency_check = 1'b0;
    $display("hn_lock %s: message taken to rsp_valid in %0d to %0d cycles over %0d answers",
             test_name, latency_min, latency_max, latency_count);
    if (latency_count < 40) fail($sformatf("%0d answers timed", latency_count));
    need("handoff", 16);
    need("err_range", 16);
  endtask

  task automatic test_queue();
    logic [TxnW-1:0] txn[NA];
    logic [TxnW-1:0] second[NA];
    int order[NA];
    order = '{2, 0, 3, 1};
    // one lock, arrival order 2, 0, 3, 1, handed on by each holder
    foreach (order[i]) txn[order[i]] = send(order[i], 0, 0);
    wait_answer(2, txn[2], 1);
    cycles(10);
    for (int i = 1; i < NA; i++) expect_none(order[i], txn[order[i]]);
    for (int i = 0; i < NA; i++) begin
      void'(send(order[i], 1, 0));
      if (i + 1 < NA) begin
        wait_answer(order[i+1], txn[order[i+1]], 1);
        for (int j = i + 2; j < NA; j++) expect_none(order[j], txn[order[j]]);
      end
    end
    settle();
    // two queues built in interleaved arrival order
    txn[0] = send(0, 0, 1);
    txn[1] = send(1, 0, 2);
    second[1] = send(1, 0, 1);
    second[0] = send(0, 0, 2);
    txn[2] = send(2, 0, 1);
    txn[3] = send(3, 0, 2);
    wait_answer(0, txn[0], 1);
    wait_answer(1, txn[1], 1);
    void'(send(0, 1, 1));
    void'(send(1, 1, 2));
    wait_answer(1, second[1], 1);
    wait_answer(0, second[0], 1);
    expect_none(2, txn[2]);
    expect_none(3, txn[3]);
    void'(send(1, 1, 1));
    void'(send(0, 1, 2));
    wait_answer(2, txn[2], 1);
    wait_answer(3, txn[3], 1);
    void'(send(2, 1, 1));
    void'(send(3, 1, 2));
    settle();
    // lock, unlock and lock of one line in consecutive cycles
    void'(send(0, 0, 3));
    void'(send(0, 1, 3));
    txn[1] = send(1, 0, 3);
    void'(send(1, 1, 3));
    txn[2] = send(2, 0, 3);
    txn[3] = send(3, 0, 3);
    void'(send(2, 1, 3));
    wait_answer(3, txn[3], 1);
    void'(send(3, 1, 3));
    settle();
    // four queues of four agents, heads unlocked in turn
    for (int l = 4; l < 8; l++) begin
      for (int a = 0; a < NA; a++) void'(send((a + l) % NA, 0, l));
    end
    settle();
    for (int i = 0; i < NA; i++) begin
      for (int l = 4; l < 8; l++) void'(send((i + l) % NA, 1, l));
      settle();
    end
    need("handoff", 20);
    need("queued", 20);
  endtask

  task automatic test_relock();
    logic [TxnW-1:0] first;
    logic [TxnW-1:0] other;
    logic [TxnW-1:0] again;
    logic [TxnW-1:0] third;
    // relock behind a waiter of another agent
    first = send(0, 0, 0);
    wait_answer(0, first, 1);
    other = send(1, 0, 0);
    again = send(0, 0, 0);
    cycles(8);
    expect_none(1, other);
    expect_none(0, again);
    void'(send(0, 1, 0));
    wait_answer(1, other, 1);
    expect_none(0, again);
    void'(send(1, 1, 0));
    wait_answer(0, again, 1);
    void'(send(0, 1, 0));
    settle();
    // relock with nobody waiting, handed to the agent's own node
    first = send(2, 0, 3);
    again = send(2, 0, 3);
    wait_answer(2, first, 1);
    cycles(6);
    expect_none(2, again);
    void'(send(2, 1, 3));
    wait_answer(2, again, 1);
    // a relock after the hand-off is no error
    third = send(2, 0, 3);
    cycles(6);
    expect_none(2, third);
    void'(send(2, 1, 3));
    wait_answer(2, third, 1);
    void'(send(2, 1, 3));
    settle();
    // a third lock while the relock waits is an error
    first = send(3, 0, 5);
    again = send(3, 0, 5);
    third = send(3, 0, 5);
    wait_answer(3, third, 2);
    void'(send(3, 1, 5));
    wait_answer(3, again, 1);
    void'(send(3, 1, 5));
    settle();
    need("relock", 4);
    need("handoff_own", 3);
    need("err_waits", 1);
  endtask

  task automatic test_stale();
    logic [TxnW-1:0] txn[3];
    // unlock of a free lock, of another agent's lock, by a waiter, outside the window, twice
    void'(send(0, 1, 0));
    txn[0] = send(1, 0, 1);
    wait_answer(1, txn[0], 1);
    void'(send(2, 1, 1));
    txn[1] = send(2, 0, 1);
    cycles(6);
    void'(send(2, 1, 1));
    void'(send(3, 1, 8));
    void'(send(3, 1, 9));
    cycles(6);
    // the queue is as it was: agent 1 holds, agent 2 waits
    expect_none(2, txn[1]);
    void'(send(1, 1, 1));
    void'(send(1, 1, 1));
    wait_answer(2, txn[1], 1);
    void'(send(2, 1, 1));
    void'(send(2, 1, 1));
    settle();
    // a stale unlock between two back-to-back locks of the same line
    txn[0] = send(0, 0, 2);
    void'(send(1, 1, 2));
    txn[1] = send(1, 0, 2);
    wait_answer(0, txn[0], 1);
    void'(send(0, 1, 2));
    wait_answer(1, txn[1], 1);
    void'(send(1, 1, 2));
    settle();
    need("stale", 8);
  endtask

  task automatic test_errors();
    logic [TxnW-1:0] txn[6];
    // node overflow: four locks held, the fifth refused without taking a node
    for (int l = 0; l < 4; l++) txn[l] = send(1, 0, l);
    txn[4] = send(1, 0, 4);
    for (int l = 0; l < 4; l++) wait_answer(1, txn[l], 1);
    wait_answer(1, txn[4], 2);
    // a relock with every node in use is refused too
    txn[5] = send(1, 0, 2);
    wait_answer(1, txn[5], 2);
    void'(send(1, 1, 0));
    txn[4] = send(1, 0, 4);
    wait_answer(1, txn[4], 1);
    // waiting nodes count: agent 0 waits on three of agent 1's locks and holds one
    txn[0] = send(0, 0, 1);
    txn[1] = send(0, 0, 2);
    txn[2] = send(0, 0, 3);
    txn[3] = send(0, 0, 6);
    txn[4] = send(0, 0, 7);
    wait_answer(0, txn[3], 1);
    wait_answer(0, txn[4], 2);
    // second lock for a lock the agent already waits for, with a node free
    void'(send(0, 1, 6));
    txn[5] = send(0, 0, 2);
    wait_answer(0, txn[5], 2);
    expect_none(0, txn[1]);
    void'(send(1, 1, 2));
    wait_answer(0, txn[1], 1);
    for (int l = 1; l < 5; l++) begin
      if (l != 2) void'(send(1, 1, l));
    end
    wait_answer(0, txn[0], 1);
    wait_answer(0, txn[2], 1);
    for (int l = 1; l < 4; l++) void'(send(0, 1, l));
    settle();
    // every agent fills its nodes in one burst
    for (int a = 0; a < NA; a++) begin
      for (int l = 0; l < 5; l++) void'(send(a, 0, (a + l) % NumWindowLocks));
    end
    settle();
    for (int a = 0; a < NA; a++) begin
      for (int l = 0; l < 4; l++) void'(send(a, 1, (a + l) % NumWindowLocks));
      settle();
    end
    need("err_full", 6);
    need("err_waits", 1);
  endtask

  task automatic test_range();
    logic [TxnW-1:0] txn[4];
    // lines just outside the window, and its first and last lines
    txn[0] = send(0, 0, 8);
    txn[1] = send(1, 0, 9);
    txn[2] = send(2, 0, 0);
    txn[3] = send(3, 0, 3);
    wait_answer(0, txn[0], 2);
    wait_answer(1, txn[1], 2);
    wait_answer(2, txn[2], 1);
    wait_answer(3, txn[3], 1);
    void'(send(2, 1, 0));
    void'(send(3, 1, 3));
    settle();
    // outside the window with every node in use is a range error
    for (int l = 0; l < 4; l++) void'(send(2, 0, l));
    txn[0] = send(2, 0, 9);
    wait_answer(2, txn[0], 2);
    for (int l = 0; l < 4; l++) void'(send(2, 1, l));
    settle();
    // a window of one page, then the empty window of reset
    @(negedge clk);
    set_window(WindowBase + 1, WindowBase + 1);
    for (int l = 0; l < NumLocks; l++) void'(send(l % NA, 0, l));
    settle();
    for (int l = 0; l < NumLocks; l++) void'(send(l % NA, 1, l));
    settle();
    set_window(LockBaseReset, LockLimitReset);
    for (int l = 0; l < NumLocks; l++) void'(send((l + 1) % NA, 0, l));
    settle();
    set_window(WindowBase + 1, WindowBase);
    for (int l = 0; l < 4; l++) void'(send(l, 0, l));
    settle();
    set_window(WindowBase, WindowBase + 1);
    need("err_range", 22);
  endtask

  task automatic test_backpressure();
    int stalls_before;
    int got[NA];
    // every answer taken at once: one message per cycle
    stalls_before = stall_cycles;
    for (int k = 0; k < 30; k++) begin
      for (int a = 0; a < NA; a++) begin
        void'(send(a, k % 2, a));
        if (k % 3 == 0) void'(send(a, 0, NumWindowLocks + a % 2));
      end
    end
    settle();
    if (stall_cycles != stalls_before)
      fail($sformatf(
           "%0d cycles without a taken message while every answer was taken",
           stall_cycles - stalls_before
           ));
    // agent 1 takes no answer: the others keep theirs flowing until its queue is nearly full
    ready_pct[1] = 0;
    for (int a = 0; a < NA; a++) got[a] = delivered[a];
    for (int k = 0; k < 12; k++) begin
      for (int a = 0; a < NA; a++) begin
        if ((a == 1) && (k >= 2)) continue;
        void'(send(a, k % 2, a));
      end
    end
    cycles(60);
    for (int a = 0; a < NA; a++) begin
      if ((a != 1) && (delivered[a] - got[a] < 6))
        fail($sformatf(
             "agent %0d took %0d answers while agent 1 held its own back", a, delivered[a] - got[a]
             ));
    end
    for (int k = 0; k < 8; k++) void'(send(1, 0, NumWindowLocks));
    for (int k = 0; k < 8; k++) void'(send(k % NA, 0, NumWindowLocks + 1));
    cycles(60);
    if (expect_q[1].size() < NearlyFull) fail("agent 1's answers did not pile up");
    need("stall_room", 1);
    ready_pct[1] = 100;
    settle();
    // no agent takes an answer
    for (int a = 0; a < NA; a++) ready_pct[a] = 0;
    for (int a = 0; a < NA; a++) got[a] = delivered[a];
    for (int k = 0; k < 10; k++) begin
      for (int a = 0; a < NA; a++) void'(send(a, 0, NumWindowLocks + k % 2));
    end
    cycles(60);
    for (int a = 0; a < NA; a++) begin
      if (delivered[a] != got[a]) fail($sformatf("agent %0d took answers with ready low", a));
    end
    for (int a = 0; a < NA; a++) begin
      ready_pct[a] = 100;
      cycles(20);
    end
    settle();
    // random ready on every agent, a stream of locks and unlocks
    for (int a = 0; a < NA; a++) ready_pct[a] = 30 + 20 * a;
    for (int k = 0; k < 60; k++) begin
      for (int a = 0; a < NA; a++) begin
        void'(send(a, k % 2, (a + k / 2) % NumWindowLocks));
        if (k % 5 == 0) void'(send(a, 0, NumWindowLocks + a % 2));
      end
    end
    settle();
    for (int a = 0; a < NA; a++) ready_pct[a] = 100;
    settle();
  endtask

  task automatic test_linkdown();
    logic [TxnW-1:0] txn[NA];
    done_bound_check = 1'b1;
    // the holder goes down, its lock goes to the first waiter
    txn[0] = send(0, 0, 0);
    wait_answer(0, txn[0], 1);
    txn[1] = send(1, 0, 0);
    txn[2] = send(2, 0, 0);
    cycles(6);
    link_down(0);
    wait_answer(1, txn[1], 1);
    expect_none(2, txn[2]);
    link_up(0);
    void'(send(1, 1, 0));
    wait_answer(2, txn[2], 1);
    void'(send(2, 1, 0));
    settle();
    // a waiter in mid-queue goes down and leaves without an answer
    txn[3] = send(3, 0, 1);
    wait_answer(3, txn[3], 1);
    txn[0] = send(0, 0, 1);
    txn[1] = send(1, 0, 1);
    txn[2] = send(2, 0, 1);
    cycles(6);
    link_down(1);
    link_up(1);
    void'(send(3, 1, 1));
    wait_answer(0, txn[0], 1);
    void'(send(0, 1, 1));
    wait_answer(2, txn[2], 1);
    expect_none(1, txn[1]);
    void'(send(2, 1, 1));
    settle();
    // an agent with four nodes: two held, one waiting, one relock
    txn[2] = send(2, 0, 4);
    void'(send(2, 0, 5));
    txn[3] = send(3, 0, 6);
    wait_answer(3, txn[3], 1);
    void'(send(2, 0, 6));
    void'(send(2, 0, 4));
    txn[0] = send(0, 0, 5);
    txn[1] = send(1, 0, 4);
    settle();
    link_down(2);
    wait_answer(0, txn[0], 1);
    wait_answer(1, txn[1], 1);
    link_up(2);
    void'(send(0, 1, 5));
    void'(send(1, 1, 4));
    void'(send(3, 1, 6));
    settle();
    // two agents down in one cycle, the lock passes over both
    txn[0] = send(0, 0, 7);
    txn[1] = send(1, 0, 7);
    txn[2] = send(2, 0, 7);
    txn[3] = send(3, 0, 7);
    settle();
    link_down(0);
    link_down(1);
    wait_answer(2, txn[2], 1);
    link_up(0);
    link_up(1);
    void'(send(2, 1, 7));
    wait_answer(3, txn[3], 1);
    void'(send(3, 1, 7));
    settle();
    // a lock-grant waiting in the answer queue is dropped
    ready_pct[3] = 0;
    txn[3] = send(3, 0, 0);
    cycles(6);
    link_down(3);
    cycles(2);
    ready_pct[3] = 100;
    link_up(3);
    txn[0] = send(0, 0, 0);
    wait_answer(0, txn[0], 1);
    void'(send(0, 1, 0));
    settle();
    // messages of other agents stream in while the nodes are removed, and the agent's own lock,
    // taken in the cycle before its link goes down, is dropped
    txn[0] = send(0, 0, 1);
    void'(send(0, 0, 2));
    void'(send(0, 0, 3));
    txn[1] = send(1, 0, 1);
    settle();
    void'(send(0, 0, 6));
    for (int k = 0; k < 6; k++) begin
      void'(send(2, 0, 4));
      void'(send(3, 0, 5));
      void'(send(2, 1, 4));
      void'(send(3, 1, 5));
    end
    cycles(1);
    link_down(0);
    for (int k = 0; k < 6; k++) begin
      void'(send(2, 0, 4));
      void'(send(3, 0, 5));
      void'(send(2, 1, 4));
      void'(send(3, 1, 5));
    end
    wait_answer(1, txn[1], 1);
    link_up(0);
    void'(send(1, 1, 1));
    settle();
    // down with no node: done stays high, and a message not yet offered is discarded
    link_down(3);
    void'(send(3, 0, 0));
    cycles(10);
    link_up(3);
    settle();
    done_bound_check = 1'b0;
    $display("hn_lock %s: link-down to done in %0d to %0d cycles", test_name, done_delay_min,
             done_delay_max);
    need("remove_handoff", 5);
    need("remove_waiter", 3);
    need("done_rise", 6);
    need("dropped_down", 1);
    need("discarded_down", 1);
  endtask

  task automatic test_linkdown_room();
    logic [TxnW-1:0] txn[NA];
    logic [TxnW-1:0] second;
    logic [TxnW-1:0] later;
    done_bound_check = 1'b1;
    // a waiter goes down while agent 0's answer queue is full, and its removal answers nobody
    txn[2] = send(2, 0, 0);
    wait_answer(2, txn[2], 1);
    txn[1] = send(1, 0, 0);
    cycles(6);
    hold_answers(0, AnsDepth);
    link_down(1);
    link_up(1);
    expect_none(1, txn[1]);
    release_answers(0);
    void'(send(2, 1, 0));
    settle();
    // the holder goes down with that queue full, and its lock goes to agent 3, which has room
    txn[2] = send(2, 0, 1);
    wait_answer(2, txn[2], 1);
    txn[3] = send(3, 0, 1);
    cycles(6);
    hold_answers(0, AnsDepth);
    link_down(2);
    wait_answer(3, txn[3], 1);
    link_up(2);
    release_answers(0);
    void'(send(3, 1, 1));
    settle();
    // a hand-off to agent 0, whose queue is full, keeps its lock-grant and the link-down ends
    // at once. A later link-down hands a lock to agent 3 meanwhile.
    txn[1] = send(1, 0, 2);
    wait_answer(1, txn[1], 1);
    txn[0] = send(0, 0, 2);
    txn[3] = send(3, 0, 3);
    wait_answer(3, txn[3], 1);
    void'(send(1, 0, 3));
    txn[2] = send(2, 0, 4);
    wait_answer(2, txn[2], 1);
    void'(send(2, 0, 3));
    second = send(3, 0, 4);
    cycles(6);
    hold_answers(0, AnsDepth);
    link_down(1);
    link_up(1);
    link_down(2);
    wait_answer(3, second, 1);
    link_up(2);
    cycles(20);
    expect_none(0, txn[0]);
    release_answers(0);
    wait_answer(0, txn[0], 1);
    void'(send(0, 1, 2));
    void'(send(3, 1, 3));
    void'(send(3, 1, 4));
    settle();
    // two hand-offs to agent 0 with room for one: the second is kept, and the lock messages of
    // agents 0 and 2 sent meanwhile wait for it
    txn[1] = send(1, 0, 5);
    second = send(1, 0, 6);
    wait_answer(1, txn[1], 1);
    wait_answer(1, second, 1);
    txn[0] = send(0, 0, 5);
    txn[3] = send(0, 0, 6);
    cycles(6);
    hold_answers(0, AnsDepth - 1);
    link_down(1);
    link_up(1);
    txn[2] = send(2, 0, 7);
    later  = send(0, 0, NumWindowLocks);
    cycles(20);
    expect_none(2, txn[2]);
    if (expect_q[0].size() != AnsDepth + 1)
      fail($sformatf("agent 0 owed %0d answers, %0d expected", expect_q[0].size(), AnsDepth + 1));
    release_answers(0);
    wait_answer(0, txn[0], 1);
    wait_answer(0, txn[3], 1);
    wait_answer(2, txn[2], 1);
    wait_answer(0, later, 2);
    if ((answered_at[0][later] <= answered_at[0][txn[0]]) ||
        (answered_at[0][later] <= answered_at[0][txn[3]]))
      fail("a lock of agent 0 sent after a hand-off was answered ahead of its lock-grant");
    void'(send(0, 1, 5));
    void'(send(0, 1, 6));
    void'(send(2, 1, 7));
    settle();
    done_bound_check = 1'b0;
    $display("hn_lock %s: link-down to done in %0d to %0d cycles", test_name, done_delay_min,
             done_delay_max);
    need("remove_handoff", 5);
    need("remove_waiter", 3);
    need("done_rise", 5);
  endtask

  task automatic test_linkdown_hold();
    logic [TxnW-1:0] txn  [NA];
    logic [TxnW-1:0] later[NA];
    done_bound_check = 1'b1;
    // agent 1 waits for agent 0's lock and takes no answers with its answer queue full. Agent 0's
    // link-down ends within its removals, and no lock message is taken until agent 1 takes
    // answers again and its lock-grant is queued.
    txn[0] = send(0, 0, 0);
    wait_answer(0, txn[0], 1);
    txn[1] = send(1, 0, 0);
    cycles(6);
    hold_answers(1, AnsDepth);
    link_down(0);
    cycles(5);
    link_up(0);
    later[2] = send(2, 0, 1);
    later[1] = send(1, 0, NumWindowLocks + 1);
    later[0] = send(0, 0, 2);
    cycles(200);
    expect_none(1, txn[1]);
    expect_none(2, later[2]);
    expect_none(0, later[0]);
    if (msg_ready) fail("msg_ready high while a lock-grant is kept");
    release_answers(1);
    wait_answer(1, txn[1], 1);
    wait_answer(1, later[1], 2);
    wait_answer(2, later[2], 1);
    wait_answer(0, later[0], 1);
    if (answered_at[1][later[1]] <= answered_at[1][txn[1]])
      fail("a lock of agent 1 sent after the hand-off was answered ahead of its lock-grant");
    void'(send(1, 1, 0));
    void'(send(2, 1, 1));
    void'(send(0, 1, 2));
    settle();
    // the kept lock-grant is dropped when agent 1's link goes down, and the lock goes on to
    // agent 2, which waits behind it
    txn[0] = send(0, 0, 3);
    wait_answer(0, txn[0], 1);
    txn[1] = send(1, 0, 3);
    txn[2] = send(2, 0, 3);
    cycles(6);
    hold_answers(1, AnsDepth);
    link_down(0);
    link_up(0);
    cycles(10);
    expect_none(2, txn[2]);
    link_down(1);
    wait_answer(2, txn[2], 1);
    held_answers.delete();
    ready_pct[1] = 100;
    link_up(1);
    cycles(20);
    expect_none(1, txn[1]);
    void'(send(2, 1, 3));
    settle();
    // one link-down hands two locks to agent 1, whose queue is full, and one to agent 3
    txn[0]   = send(0, 0, 4);
    later[0] = send(0, 0, 5);
    txn[2]   = send(0, 0, 6);
    wait_answer(0, txn[0], 1);
    wait_answer(0, later[0], 1);
    wait_answer(0, txn[2], 1);
    txn[1]   = send(1, 0, 4);
    later[1] = send(1, 0, 5);
    txn[3]   = send(3, 0, 6);
    cycles(6);
    hold_answers(1, AnsDepth);
    link_down(0);
    wait_answer(3, txn[3], 1);
    link_up(0);
    cycles(20);
    expect_none(1, txn[1]);
    expect_none(1, later[1]);
    release_answers(1);
    wait_answer(1, txn[1], 1);
    wait_answer(1, later[1], 1);
    void'(send(1, 1, 4));
    void'(send(1, 1, 5));
    void'(send(3, 1, 6));
    settle();
    done_bound_check = 1'b0;
    $display("hn_lock %s: link-down to done in %0d to %0d cycles", test_name, done_delay_min,
             done_delay_max);
    need("remove_handoff", 5);
    need("done_rise", 4);
    need("kept", 100);
  endtask

  task automatic test_linkdown_two_kept();
    logic [TxnW-1:0] txn       [NA];
    logic [TxnW-1:0] held_three[ $];
    done_bound_check = 1'b1;
    // Agent 0 holds four locks. Agent 1 waits for the first with its answer queue full, and agent
    // 3 for the other three with two answers in its queue, so the link-down of agent 0 keeps one
    // lock-grant for each. Both enter their queues as soon as the agents take answers again, in
    // the same cycle.
    for (int l = 0; l < LocksPerAgent; l++) begin
      txn[0] = send(0, 0, l);
      wait_answer(0, txn[0], 1);
    end
    txn[1] = send(1, 0, 0);
    for (int l = 1; l < LocksPerAgent; l++) txn[3] = send(3, 0, l);
    cycles(6);
    hold_answers(3, AnsDepth - 2);
    held_three = held_answers;
    hold_answers(1, AnsDepth);
    link_down(0);
    link_up(0);
    cycles(20);
    expect_none(1, txn[1]);
    expect_none(3, txn[3]);
    ready_pct[1] = 100;
    ready_pct[3] = 100;
    foreach (held_three[k]) wait_answer(3, held_three[k], 2);
    release_answers(1);
    wait_answer(1, txn[1], 1);
    wait_answer(3, txn[3], 1);
    if (answered_at[1][txn[1]] != answered_at[3][txn[3]])
      fail($sformatf(
           "kept lock-grants answered at cycles %0d and %0d",
           answered_at[1][txn[1]],
           answered_at[3][txn[3]]
           ));
    void'(send(1, 1, 0));
    for (int l = 1; l < LocksPerAgent; l++) void'(send(3, 1, l));
    settle();
    done_bound_check = 1'b0;
    need("kept", 20);
  endtask

  task automatic run_random(int run_cycles);
    int stop_at;
    random_on = 1'b1;
    random_stop = 1'b0;
    done_bound_check = 1'b1;
    next_ready_change = 0;
    stop_at = cyc + run_cycles;
    while (cyc < stop_at) @(negedge clk);
    random_stop = 1'b1;
    next_ready_change = 0;
    for (int k = 0; k < 20000; k++) begin
      bit left;
      @(negedge clk);
      left = (down_want != '0) || (down != '0) || busy;
      for (int l = 0; l < NumLocks; l++) begin
        if (lockq[l].size() != 0) left = 1'b1;
      end
      for (int a = 0; a < NA; a++) begin
        if (expect_q[a].size() != 0) left = 1'b1;
      end
      if (!left) break;
    end
    done_bound_check = 1'b0;
    random_on = 1'b0;
    settle();
    for (int l = 0; l < NumLocks; l++) begin
      if (lockq[l].size() != 0) fail($sformatf("lock %0d still queued at the end", l));
    end
    need("handoff", 50);
    need("relock", 5);
    need("stale", 10);
    need("err_range", 10);
    need("err_full", 1);
    need("remove_handoff", 3);
    need("remove_waiter", 3);
    need("stall_room", 1);
    need("dropped_down", 1);
  endtask

  // SETTINGS
  task automatic settings();
    msg_pct = 60;
    unlock_pct = 35;
    stale_pct = 5;
    range_pct = 5;
    dup_pct = 5;
    locks_used = NumWindowLocks;
    down_permille = 0;
    max_down = 1;
    down_min = 5;
    down_max = 60;
    ready_period = 300;
    case (test_name)
      "random_a": begin
        down_permille = 3;
      end
      "random_b": begin
        msg_pct = 90;
        unlock_pct = 25;
        locks_used = 4;
        down_permille = 10;
        max_down = 2;
        ready_period = 100;
      end
      default: ;
    endcase
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_a";
    errors = 0;
    cyc = 0;
    // Reset falls after time zero, so that every register of the unit sees its edge.
    rst_n = 1'b1;
    msg_valid = 1'b0;
    msg = '0;
    rsp_ready = '0;
    down = '0;
    cfg = '0;
    cfg.range_base = RangeBaseReset;
    cfg.range_limit = RangeLimitReset;
    cfg.snp_timeout = SnpTimeoutReset;
    cfg.mem_timeout = MemTimeoutReset;
    cfg.tick_div = HnTickDivReset;
    set_window(WindowBase, WindowBase + 1);
    down_want = '0;
    last_down = '0;
    reset_want = 1'b1;
    done_bound_check = 1'b0;
    latency_check = 1'b0;
    latency_min = 1000;
    latency_max = 0;
    latency_count = 0;
    done_delay_min = 1000;
    done_delay_max = 0;
    stall_cycles = 0;
    random_on = 1'b0;
    offer_dup = 1'b0;
    for (int a = 0; a < NA; a++) begin
      ready_pct[a] = 100;
      next_txn[a]  = TxnW'(40 * a);
      delivered[a] = 0;
      up_after[a]  = 0;
      for (int t = 0; t < 256; t++) begin
        answered[a][t] = 0;
        answered_at[a][t] = 0;
      end
    end
    clear_model();
    settings();
    #0.2 rst_n = 1'b0;
    cycles(5);
    reset_want = 1'b0;
    cycles(4);
    case (test_name)
      "reset": test_reset();
      "free": test_free();
      "latency": test_latency();
      "queue": test_queue();
      "relock": test_relock();
      "stale": test_stale();
      "errors": test_errors();
      "range": test_range();
      "backpressure": test_backpressure();
      "linkdown": test_linkdown();
      "linkdown_room": test_linkdown_room();
      "linkdown_hold": test_linkdown_hold();
      "linkdown_two_kept": test_linkdown_two_kept();
      "random_a", "random_b": run_random(20000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    settle();
    finish_checks();
    $finish;
  end

  // CYCLE WATCHDOG
  initial begin
    #1;
    wait (cyc >= 200000);
    fail("cycle watchdog");
    finish_checks();
    $finish;
  end

  function automatic void finish_checks();
    for (int a = 0; a < NA; a++) begin
      if (!down[a] && (expect_q[a].size() != 0))
        fail($sformatf(
             "%0d answers to agent %0d never sent, first txn %0d",
             expect_q[a].size(),
             a,
             expect_q[a][0].txn
             ));
      if (!down[a] && !done[a]) fail($sformatf("done of agent %0d low at the end", a));
    end
    if (fault_q.size() != 0) fail($sformatf("%0d lock errors without a fault", fault_q.size()));
    if (seen_errors != model_errors)
      fail($sformatf("%0d error events for %0d lock errors", seen_errors, model_errors));
    if (seen_faults != model_errors)
      fail($sformatf("%0d faults for %0d lock errors", seen_faults, model_errors));
    if ((seen_grants > model_grants) || (seen_grants < model_grants - grant_slack))
      fail($sformatf(
           "%0d grant events for %0d lock-grants, %0d of them from link-downs of link-downs",
           seen_grants,
           model_grants,
           grant_slack
           ));
    $display(
        "hn_lock %s: %0d cycles, lock-grants %0d, lock errors %0d, answers taken %0d %0d %0d %0d",
        test_name, cyc, model_grants, model_errors, delivered[0], delivered[1], delivered[2],
        delivered[3]);
    foreach (cov[name]) $display("hn_lock %s: case %s %0d", test_name, name, cov[name]);
    if (errors == 0) $display("hn_lock %s: 1 passed, 0 failed", test_name);
    else $display("hn_lock %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    if (errors != 0) $error("hn_lock %s failed", test_name);
  endfunction

endmodule
