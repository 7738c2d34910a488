// Request and eviction trackers: line CAM and chains, filter operations, grants and memory reads.
module ckb_hn_trk_req
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_trk_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumAgents-1:0] down_i,

    input  logic                                adm_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_req_t                         adm_i,  // the fields of an acquire request
    // verilator lint_on UNUSEDSIGNAL
    output logic        [   ReqTrkW:0]          trk_free_o,
    output logic        [NumAgents-1:0][ReqTrkW:0] trk_count_o,
    output logic        [NumAgents-1:0]         drained_o,

    // SF_FINAL, SF_EVICT and SF_ACQ offer, and every filter result
    output logic                                 op_valid_o,
    output ckb_hn_sf_req_t                       op_o,
    input  logic                                 op_take_i,
    input  logic                                 sf_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_sf_rsp_t                       sf_rsp_i,  // hit and freed are not needed
    // verilator lint_on UNUSEDSIGNAL
    output ckb_hn_way_hold_t [NumReqTrk-1:0]     way_hold_o,

    // snoop bookkeeping
    output logic                                 load_valid_o,
    output logic             [   HnTrkW-1:0]     load_tag_o,
    output logic             [NumAgents-1:0]     load_todo_o,
    output logic                                 load_owner_valid_o,
    output logic             [   AgentW-1:0]     load_owner_o,
    output logic             [   NumTrk-1:0]     quiet_o,
    output logic [NumTrk-1:0][LineAddrW-1:0]     laddr_o,
    output logic                                 applied_valid_o,
    output logic             [   AgentW-1:0]     applied_agent_o,
    output logic             [   NumTrk-1:0]     applied_hit_o,
    input  logic             [   NumTrk-1:0]     snp_busy_i,
    input  logic [NumTrk-1:0][NumAgents-1:0]     snp_ret_i,

    // grants
    input  logic        [NumAgents-1:0] room_i,
    output logic                        grant_valid_o,
    output logic        [   AgentW-1:0] grant_agent_o,
    output ckb_hn_rsp_t                 grant_o,
    input  logic        [NumAgents-1:0] grant_sent_i,  // a grant left the port, a cycle ago
    input  logic        [NumAgents-1:0] rsp_stall_i,   // the port holds no RSP credit
    input  logic        [NumAgents-1:0] rsp_wait_i,    // an answer waits for an RSP credit

    // answers held for room, and H5 waits, while another request waits on them
    input  logic [NumReqTrk-1:0]                dat_wait_i,
    output logic [NumReqTrk-1:0][NumAgents-1:0] held_o,

    // memory reads
    output logic                 mrd_valid_o,
    output ckb_hn_mem_rd_t       mrd_o,
    input  logic                 mrd_ready_i,
    input  logic                 mrd_done_valid_i,
    input  logic [  ReqTrkW-1:0] mrd_done_trk_i,
    input  logic                 mwr_done_valid_i,
    output logic [LineAddrW-1:0] chk_laddr_o,
    input  logic                 chk_block_i
);

  localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1;

  ckb_hn_agents_t down_all;
  assign down_all = ckb_hn_agents_t'(down_i);

  // TRACKER STATE
  // Request trackers are 0..31 and eviction trackers 32..35 of the line, tail and predecessor
  // arrays.
  ckb_hn_rt_state_e rt_q[NumReqTrk];
  ckb_hn_rt_state_e rt_d[NumReqTrk];
  ckb_hn_et_state_e et_q[NumEvTrk];
  ckb_hn_et_state_e et_d[NumEvTrk];

  logic [NumTrk-1:0][LineAddrW-1:0] laddr_q;
  logic [NumTrk-1:0] tail_q, tail_d;
  logic [NumTrk-1:0][HnTrkW-1:0] pred_q;

  logic [NumReqTrk-1:0][AgentW-1:0] r_agent_q;
  logic [NumReqTrk-1:0][NumAgents-1:0] r_agent_onehot_q;  // for lookups by agent
  ckb_hn_kind_e [NumReqTrk-1:0] r_kind_q;
  logic [NumReqTrk-1:0][TxnW-1:0] r_txn_q;
  logic [NumReqTrk-1:0][AddrBytes-1:0] r_apar_q;
  logic [NumReqTrk-1:0] r_range_q;
  logic [NumReqTrk-1:0] r_perr_q, r_perr_d;
  logic [NumReqTrk-1:0] r_hold_q, r_hold_d;
  logic [NumReqTrk-1:0][WayW-1:0] r_way_q;
  logic [NumReqTrk-1:0][EvTrkW-1:0] r_ev_q;
  logic [NumReqTrk-1:0] r_wblock_q, r_wblock_d;
  logic [NumReqTrk-1:0] r_out_q, r_out_d;  // grant given, not yet sent by the port

  logic [NumEvTrk-1:0][ReqTrkW-1:0] e_req_q;
  logic [NumEvTrk-1:0][WayW-1:0] e_way_q;

  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0] chain;
  logic [NumTrk-1:0] ending;
  logic [2**HnTrkW-1:0] ending_all;  // every predecessor index reads a defined bit
  logic [NumReqTrk-1:0] r_down;

  logic retire_valid_q;
  logic [ReqTrkW-1:0] retire_idx_q;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_req_vec
    assign busy[t] = (rt_q[t] != RT_FREE);
    assign chain[t] = (rt_q[t] == RT_CHAIN);
    assign ending[t] = retire_valid_q && (retire_idx_q == ReqTrkW'(t));
    assign r_down[t] = ((r_agent_onehot_q[t] & down_i) != '0);
  end

  for (genvar e = 0; e < NumEvTrk; e++) begin : g_ev_vec
    assign busy[NumReqTrk+e] = (et_q[e] != ET_FREE);
    assign chain[NumReqTrk+e] = (et_q[e] == ET_CHAIN);
    assign ending[NumReqTrk+e] = (et_q[e] == ET_DONE);
  end

  assign ending_all = (2**HnTrkW)'(ending);

  // ADMISSION
  // The new tracker links behind the line's tail unless that tail ends in this cycle.
  logic [ReqTrkW-1:0] free_idx_q;
  logic [NumTrk-1:0] adm_match;
  logic [HnTrkW-1:0] adm_pred;
  logic adm_chain;
  logic adm_down;
  logic adm_direct;

  for (genvar k = 0; k < NumTrk; k++) begin : g_adm_cam
    assign adm_match[k] = busy[k] && tail_q[k] && !ending[k] && (laddr_q[k] == adm_i.laddr);
  end

  always_comb begin
    adm_pred = '0;
    for (int unsigned k = 0; k < NumTrk; k++) begin
      if (adm_match[k]) begin
        adm_pred = HnTrkW'(k);
      end
    end
  end

  assign adm_chain = (adm_match != '0);
  assign adm_down = down_all[adm_i.agent];
  assign adm_direct = adm_valid_i && !adm_chain && !adm_down && !adm_i.range_err;

  // FILTER RESULTS
  logic rsp_req;  // result for a request tracker
  logic [ReqTrkW-1:0] rsp_trk;
  logic rsp_acq;
  logic rsp_fin;
  logic rsp_evict;
  logic [EvTrkW-1:0] rsp_ev;
  logic handover;
  logic [EvTrkW-1:0] handover_ev;
  logic victim;
  logic [NumAgents-1:0] owner_onehot;
  logic [NumAgents-1:0] req_onehot;

  assign rsp_req = sf_rsp_valid_i && (sf_rsp_i.trk < HnTrkW'(NumReqTrk));
  assign rsp_trk = ReqTrkW'(sf_rsp_i.trk);
  assign rsp_acq = rsp_req && (sf_rsp_i.op == SF_ACQ);
  assign rsp_fin = rsp_req && (sf_rsp_i.op == SF_FINAL);
  assign rsp_evict = sf_rsp_valid_i && (sf_rsp_i.op == SF_EVICT);
  assign rsp_ev = EvTrkW'(sf_rsp_i.trk - HnTrkW'(NumReqTrk));
  assign handover = rsp_fin && (rt_q[rsp_trk] == RT_EVICT);
  assign handover_ev = r_ev_q[rsp_trk];

  // EVICTION TRACKER ALLOCATION
  logic e_free_any;
  logic [EvTrkW-1:0] e_new;
  logic [NumTrk-1:0] ev_match;
  logic ev_after_adm;
  logic ev_chain;
  logic [HnTrkW-1:0] ev_pred;

  always_comb begin
    e_free_any = 1'b0;
    e_new = '0;
    for (int e = NumEvTrk - 1; e >= 0; e--) begin
      if (et_q[e] == ET_FREE) begin
        e_free_any = 1'b1;
        e_new = EvTrkW'(e);
      end
    end
  end

  assign victim = rsp_acq && (sf_rsp_i.res == SFR_VICTIM) && !sf_rsp_i.par_err &&
      !r_down[rsp_trk] && e_free_any;

  for (genvar k = 0; k < NumTrk; k++) begin : g_ev_cam
    assign ev_match[k] = busy[k] && tail_q[k] && !ending[k] &&
        (laddr_q[k] == sf_rsp_i.victim_laddr);
  end

  // An admission of the victim's line in the same cycle goes ahead of the eviction.
  assign ev_after_adm = adm_valid_i && (adm_i.laddr == sf_rsp_i.victim_laddr);
  assign ev_chain = ev_after_adm || (ev_match != '0);

  always_comb begin
    ev_pred = '0;
    for (int unsigned k = 0; k < NumTrk; k++) begin
      if (ev_match[k]) begin
        ev_pred = HnTrkW'(k);
      end
    end
    if (ev_after_adm) begin
      ev_pred = HnTrkW'(free_idx_q);
    end
  end

  // SNOOP LOADS
  always_comb begin
    owner_onehot = '0;
    req_onehot = '0;
    if (sf_rsp_i.owner_valid) begin
      owner_onehot[AgentIdxW'(sf_rsp_i.owner)] = 1'b1;
    end
    req_onehot[AgentIdxW'(sf_rsp_i.agent)] = 1'b1;
  end

  always_comb begin
    load_valid_o = 1'b0;
    load_tag_o = sf_rsp_i.trk;
    load_todo_o = '0;
    load_owner_valid_o = sf_rsp_i.owner_valid;
    load_owner_o = sf_rsp_i.owner;
    if (rsp_acq && (sf_rsp_i.res == SFR_SNOOP) && !sf_rsp_i.par_err) begin
      load_valid_o = 1'b1;
      if ((r_kind_q[rsp_trk] == KIND_GET_OWN) || (r_kind_q[rsp_trk] == KIND_RD_UNIQUE)) begin
        load_todo_o = (sf_rsp_i.sharers[NumAgents-1:0] | owner_onehot) & ~req_onehot;
      end else begin
        load_todo_o = owner_onehot & ~req_onehot;
      end
    end
    if (rsp_evict && !sf_rsp_i.par_err) begin
      load_valid_o = 1'b1;
      load_todo_o  = sf_rsp_i.sharers[NumAgents-1:0] | owner_onehot;
    end
  end

  // SFR_APPLIED: the active tracker of that line drops the owner from its view
  logic applied;
  assign applied = sf_rsp_valid_i && (sf_rsp_i.op == SF_REL) && (sf_rsp_i.res == SFR_APPLIED) &&
      !sf_rsp_i.par_err;

  for (genvar k = 0; k < NumTrk; k++) begin : g_applied_cam
    assign applied_hit_o[k] = busy[k] && !chain[k] && (laddr_q[k] == sf_rsp_i.laddr);
  end

  assign applied_valid_o = applied;
  assign applied_agent_o = sf_rsp_i.agent;
  assign laddr_o = laddr_q;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_quiet
    assign quiet_o[t] = busy[t] && r_down[t];
  end
  assign quiet_o[NumTrk-1:NumReqTrk] = '0;

  // FILTER OPERATION OFFER
  logic [NumReqTrk-1:0] final_req;
  logic [NumReqTrk-1:0] acq_req;
  logic [NumEvTrk-1:0] evict_req;
  logic [NumEvTrk-1:0] handover_req;
  logic [NumTrk-1:0] fin_taken;
  logic [NumReqTrk-1:0] acq_taken;
  logic fast_taken;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_op_req
    assign final_req[t] = (rt_q[t] == RT_FINAL);
    assign acq_req[t] = (rt_q[t] == RT_ACQ) && !r_down[t];
  end

  for (genvar e = 0; e < NumEvTrk; e++) begin : g_op_ev
    assign evict_req[e] = (et_q[e] == ET_EVICT);
    assign handover_req[e] = (et_q[e] == ET_FINAL);
  end

  ckb_hn_trk_op #(
      .NumAgents(NumAgents)
  ) u_op (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .agent_i       (r_agent_q),
      .kind_i        (r_kind_q),
      .laddr_i       (laddr_q),
      .way_i         (r_way_q),
      .down_i        (r_down),
      .ret_i         (snp_ret_i),
      .final_req_i   (final_req),
      .acq_req_i     (acq_req),
      .evict_req_i   (evict_req),
      .handover_req_i(handover_req),
      .ev_req_i      (e_req_q),
      .ev_way_i      (e_way_q),
      .fast_valid_i  (adm_direct),
      .fast_i        (adm_i),
      .fast_trk_i    (free_idx_q),
      .op_valid_o    (op_valid_o),
      .op_o          (op_o),
      .op_take_i     (op_take_i),
      .fin_taken_o   (fin_taken),
      .acq_taken_o   (acq_taken),
      .fast_taken_o  (fast_taken)
  );

  // DECISIONS
  // A request is decided by SFR_DONE, by its SF_FINAL result, by the hand-over of its eviction,
  // or by a parity error on any of these. A get-ownership's grant goes straight to the answer
  // queue when it has room.
  logic decide;
  logic [NumReqTrk-1:0] ev_abort;
  logic bypass;
  logic [NumReqTrk-1:0] grant_req;
  logic [NumReqTrk-1:0] granted_pick;
  logic [NumReqTrk-1:0] mem_req;
  logic [NumReqTrk-1:0] mem_taken;
  logic [NumReqTrk-1:0] r_err;
  logic chk_valid;
  logic [ReqTrkW-1:0] chk_trk;
  logic chk_down;
  logic chk_block;
  logic chk_issue;

  // Results only reach trackers that wait for them (a_acq_result, a_fin_result).
  assign decide = (rsp_acq && (sf_rsp_i.par_err || (sf_rsp_i.res == SFR_DONE))) || rsp_fin;
  assign bypass = decide && !r_down[rsp_trk] && (r_kind_q[rsp_trk] == KIND_GET_OWN) &&
      room_i[AgentIdxW'(r_agent_q[rsp_trk])];

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_ans_req
    assign grant_req[t] = (rt_q[t] == RT_GRANT) && !r_down[t] &&
        ((r_agent_onehot_q[t] & room_i) != '0);
    assign mem_req[t] = (rt_q[t] == RT_MEM) && !r_down[t] && !r_wblock_q[t];
    assign r_err[t] = r_range_q[t] || r_perr_q[t];
  end

  // SET WAITS
  // A request waits for a way of its set from the result that sends it to retry until a result
  // gives it a way, so the wait spans its lookups in between. Every other request tracker of that
  // set is marked a cycle later, which keeps the set compares off the state decode.
  logic [NumReqTrk-1:0] set_wait;
  logic [NumReqTrk-1:0] r_retry_q;
  logic [NumReqTrk-1:0][NumReqTrk-1:0] same_set;
  logic [NumReqTrk-1:0] crowd_d;
  logic [NumReqTrk-1:0] crowd_q;  // a request waits for a way of this tracker's set

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_set_wait
    assign set_wait[t] = (rt_q[t] == RT_RETRY) ||
        (r_retry_q[t] && ((rt_q[t] == RT_ACQ) || (rt_q[t] == RT_ACQ_WAIT)));
    assign same_set[t][t] = 1'b0;
    for (genvar u = t + 1; u < NumReqTrk; u++) begin : g_pair
      assign same_set[t][u] = (laddr_q[t][SetW-1:0] == laddr_q[u][SetW-1:0]);
      assign same_set[u][t] = same_set[t][u];
    end
    assign crowd_d[t] = ((same_set[t] & set_wait) != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_retry_q <= '0;
      crowd_q   <= '0;
    end else begin
      r_retry_q <= set_wait;
      crowd_q   <= crowd_d;
    end
  end

  // HELD ANSWERS
  // A decided answer that waits for its agent's room, or an H5 wait while an answer to its agent
  // waits for an RSP credit, is timed with the snoops and ends through the agent's link-down
  // while a tracker is linked behind it or a request waits for a way of its set. A given grant is
  // held while its port has no RSP credit. The room and the credit state are taken a cycle late
  // and the link state not at all, which keeps these loads off the grant path. The snoop unit
  // drops the report of an agent that is down.
  logic [NumAgents-1:0] room_late_q;
  logic [NumAgents-1:0] stall_late_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumReqTrk-1:0] held_by_set;  // read by a cover only
  logic [NumReqTrk-1:0] held_in_h5;  // read by a cover only
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_late_q  <= '0;
      stall_late_q <= '0;
    end else begin
      room_late_q  <= room_i;
      stall_late_q <= rsp_stall_i;
    end
  end

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_held
    logic queued;
    logic grant_wait;
    logic sent_wait;
    logic data_wait;
    logic own_wait;
    assign queued = !tail_q[t] || crowd_q[t];
    assign grant_wait = (rt_q[t] == RT_GRANT);
    assign sent_wait = r_out_q[t];
    assign data_wait = (rt_q[t] == RT_MEM_WAIT) && dat_wait_i[t];
    assign own_wait = (rt_q[t] == RT_OWN_WAIT);
    for (genvar a = 0; a < NumAgents; a++) begin : g_agent
      assign held_o[t][a] = r_agent_onehot_q[t][a] && queued &&
          (data_wait || (grant_wait && !room_late_q[a]) || (sent_wait && stall_late_q[a]) ||
           (own_wait && rsp_wait_i[a]));
    end
    assign held_by_set[t] = (held_o[t] != '0) && tail_q[t];
    assign held_in_h5[t]  = (held_o[t] != '0) && own_wait;
  end

  // GRANTS IN FLIGHT
  // A get-ownership retires only once its port has sent the grant, so the next request of its
  // line waits behind it until then. Grants of one agent leave in the order they were given, so
  // each tracker keeps the number of its grant and the sent reports are counted. Both counts meet
  // while the agent is down, as its queues are emptied then. The wait is a flag beside the state,
  // which keeps it out of the state's next-state logic.
  logic [NumAgents-1:0][GrantSeqW-1:0] given_q;
  logic [NumAgents-1:0][GrantSeqW-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      given_q <= '0;
      sent_q  <= '0;
      r_out_q <= '0;
    end else begin
      r_out_q <= r_out_d;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (grant_valid_o && (grant_agent_o == AgentW'(a))) begin
          given_q[a] <= given_q[a] + GrantSeqW'(1);
        end
        if (down_all[a]) begin
          sent_q[a] <= given_q[a];
        end else if (grant_sent_i[a]) begin
          sent_q[a] <= sent_q[a] + GrantSeqW'(1);
        end
      end
    end
  end

  ckb_hn_trk_ans u_ans (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .agent_i      (r_agent_q),
      .txn_i        (r_txn_q),
      .laddr_i      (laddr_q[NumReqTrk-1:0]),
      .apar_i       (r_apar_q),
      .err_i        (r_err),
      .down_i       (r_down),
      .bypass_i     (bypass),
      .bypass_trk_i (rsp_trk),
      .bypass_err_i (sf_rsp_i.par_err),
      .grant_req_i  (grant_req),
      .granted_o    (granted_pick),
      .grant_valid_o(grant_valid_o),
      .grant_agent_o(grant_agent_o),
      .grant_o      (grant_o),
      .mem_req_i    (mem_req),
      .mem_taken_o  (mem_taken),
      .chk_valid_o  (chk_valid),
      .chk_trk_o    (chk_trk),
      .chk_down_o   (chk_down),
      .chk_block_o  (chk_block),
      .chk_issue_o  (chk_issue),
      .chk_laddr_o  (chk_laddr_o),
      .chk_block_i  (chk_block_i),
      .mrd_valid_o  (mrd_valid_o),
      .mrd_o        (mrd_o),
      .mrd_ready_i  (mrd_ready_i)
  );

  // RETIRE
  // One request tracker a cycle, picked a cycle ahead.
  logic [NumReqTrk-1:0] ret_req;
  logic [ReqTrkW-1:0] ret_idx;
  logic ret_any;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_ret_req
    assign ret_req[t] = (rt_q[t] == RT_DONE) && !ending[t] && !r_out_q[t];
  end

  // One-hot grant unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_ret_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ret_req),
      .advance_i  (ret_any),
      .gnt_o      (),
      .gnt_idx_o  (ret_idx),
      .gnt_valid_o(ret_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_idx_q <= '0;
    end else begin
      retire_valid_q <= ret_any;
      retire_idx_q <= ret_idx;
    end
  end

  // RETRY
  // A full set is looked up again when a tracker of that set retires, when an eviction ends,
  // or every 16 cycles, since the busy ways that made it full may have had no tracker.
  logic [RetryW-1:0] retry_cnt_q;
  logic retry_tick;
  logic ev_end_any;
  logic [SetW-1:0] retire_set;

  assign retry_tick = (retry_cnt_q == '0);
  assign ev_end_any = (ending[NumTrk-1:NumReqTrk] != '0);
  assign retire_set = laddr_q[retire_idx_q][SetW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_cnt_q <= '0;
    end else begin
      retry_cnt_q <= retry_cnt_q + RetryW'(1);
    end
  end

  // REQUEST TRACKER NEXT STATE
  for (genvar t = 0; t < NumReqTrk; t++) begin : g_rt
    logic alloc;
    logic rsp_me;
    logic acq_sent;
    logic fin_sent;
    logic granted;
    logic pred_end;
    logic h5_wake;
    logic retry_wake;
    logic chk_me;
    logic [GrantSeqW-1:0] seq_q;
    logic sent_me;
    ckb_hn_rt_state_e active_state;
    ckb_hn_rt_state_e decided_state;

    assign alloc = adm_valid_i && (free_idx_q == ReqTrkW'(t));
    assign rsp_me = rsp_req && (rsp_trk == ReqTrkW'(t));
    assign acq_sent = acq_taken[t] || (fast_taken && alloc);
    assign fin_sent = fin_taken[t];
    assign granted = (bypass && rsp_me) || granted_pick[t];
    assign pred_end = ending_all[pred_q[t]];
    assign h5_wake = applied && applied_hit_o[t] && (r_agent_q[t] == sf_rsp_i.agent);
    assign retry_wake = retry_tick || ev_end_any ||
        (retire_valid_q && (retire_set == laddr_q[t][SetW-1:0]));
    assign chk_me = chk_valid && (chk_trk == ReqTrkW'(t));
    assign sent_me = grant_sent_i[AgentIdxW'(r_agent_q[t])] &&
        (sent_q[AgentIdxW'(r_agent_q[t])] == seq_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_q <= '0;
      end else if (granted) begin
        seq_q <= given_q[AgentIdxW'(r_agent_q[t])];
      end
    end

    assign r_out_d[t] = granted || (r_out_q[t] && !sent_me && !r_down[t]);

    // first state of an active tracker, and the state after its decision
    always_comb begin
      if (r_down[t]) begin
        active_state = RT_DONE;
      end else if (r_range_q[t]) begin
        active_state = (r_kind_q[t] == KIND_GET_OWN) ? RT_GRANT : RT_MEM;
      end else begin
        active_state = RT_ACQ;
      end
      if (r_down[t] || granted) begin
        decided_state = RT_DONE;
      end else if (r_kind_q[t] == KIND_GET_OWN) begin
        decided_state = RT_GRANT;
      end else begin
        decided_state = RT_MEM;
      end
    end

    always_comb begin
      rt_d[t] = rt_q[t];
      r_perr_d[t] = r_perr_q[t];
      r_hold_d[t] = r_hold_q[t];
      r_wblock_d[t] = r_wblock_q[t] && !mwr_done_valid_i;
      unique case (rt_q[t])
        RT_FREE: begin
          if (alloc) begin
            r_perr_d[t] = 1'b0;
            r_hold_d[t] = 1'b0;
            r_wblock_d[t] = 1'b0;
            if (adm_chain) begin
              rt_d[t] = RT_CHAIN;
            end else if (adm_down) begin
              rt_d[t] = RT_DONE;
            end else if (adm_i.range_err) begin
              rt_d[t] = (adm_i.kind == KIND_GET_OWN) ? RT_GRANT : RT_MEM;
            end else begin
              rt_d[t] = acq_sent ? RT_ACQ_WAIT : RT_ACQ;
            end
          end
        end
        RT_CHAIN: begin
          if (pred_end) begin
            rt_d[t] = active_state;
          end
        end
        RT_ACQ: begin
          if (r_down[t]) begin
            rt_d[t] = RT_DONE;
          end else if (acq_sent) begin
            rt_d[t] = RT_ACQ_WAIT;
          end
        end
        RT_ACQ_WAIT: begin
          if (rsp_me) begin
            if (sf_rsp_i.par_err) begin
              r_perr_d[t] = 1'b1;
              rt_d[t] = decided_state;
            end else begin
              unique case (sf_rsp_i.res)
                SFR_DONE: begin
                  r_hold_d[t] = sf_rsp_i.way_valid;
                  rt_d[t] = decided_state;
                end
                SFR_SNOOP: begin
                  r_hold_d[t] = 1'b1;
                  rt_d[t] = RT_SNOOP;
                end
                SFR_WAIT: begin
                  r_hold_d[t] = sf_rsp_i.way_valid;
                  rt_d[t] = r_down[t] ? RT_DONE : RT_OWN_WAIT;
                end
                SFR_VICTIM: begin
                  if (r_down[t]) begin
                    rt_d[t] = RT_DONE;
                  end else if (e_free_any) begin
                    r_hold_d[t] = 1'b1;
                    rt_d[t] = RT_EVICT;
                  end else begin
                    rt_d[t] = RT_RETRY;
                  end
                end
                default: begin
                  rt_d[t] = r_down[t] ? RT_DONE : RT_RETRY;
                end
              endcase
            end
          end
        end
        RT_OWN_WAIT: begin
          if (r_down[t]) begin
            rt_d[t] = RT_DONE;
          end else if (h5_wake) begin
            rt_d[t] = RT_ACQ;
          end
        end
        RT_RETRY: begin
          if (r_down[t]) begin
            rt_d[t] = RT_DONE;
          end else if (retry_wake) begin
            rt_d[t] = RT_ACQ;
          end
        end
        RT_SNOOP: begin
          if (!snp_busy_i[t]) begin
            rt_d[t] = RT_FINAL;
          end
        end
        RT_FINAL: begin
          if (fin_sent) begin
            rt_d[t] = RT_FINAL_WAIT;
          end
        end
        RT_FINAL_WAIT, RT_EVICT: begin
          if (rsp_me && (sf_rsp_i.op == SF_FINAL)) begin
            r_perr_d[t] = r_perr_q[t] || sf_rsp_i.par_err;
            rt_d[t] = decided_state;
          end else if (ev_abort[t]) begin
            r_perr_d[t] = 1'b1;
            rt_d[t] = decided_state;
          end
        end
        RT_MEM: begin
          if (r_down[t]) begin
            rt_d[t] = RT_DONE;
          end else if (mem_taken[t]) begin
            rt_d[t] = RT_MEM_CHK;
          end
        end
        RT_MEM_CHK: begin
          if (chk_me && chk_down) begin
            rt_d[t] = RT_DONE;
          end else if (chk_me && chk_block) begin
            rt_d[t] = RT_MEM;
            r_wblock_d[t] = !mwr_done_valid_i;
          end else if (chk_me && chk_issue) begin
            rt_d[t] = RT_MEM_WAIT;
          end
        end
        RT_MEM_WAIT: begin
          if (mrd_done_valid_i && (mrd_done_trk_i == ReqTrkW'(t))) begin
            rt_d[t] = RT_DONE;
          end
        end
        RT_GRANT: begin
          if (r_down[t] || granted) begin
            rt_d[t] = RT_DONE;
          end
        end
        RT_DONE: begin
          if (ending[t]) begin
            rt_d[t] = RT_FREE;
            r_hold_d[t] = 1'b0;
          end
        end
        default: begin
          rt_d[t] = RT_FREE;
        end
      endcase
    end
  end

  // EVICTION TRACKER NEXT STATE
  for (genvar e = 0; e < NumEvTrk; e++) begin : g_et
    logic alloc;
    logic sent;
    logic rsp_me;

    assign alloc = victim && (e_new == EvTrkW'(e));
    assign sent = fin_taken[NumReqTrk+e];
    assign rsp_me = rsp_evict && (rsp_ev == EvTrkW'(e));

    always_comb begin
      et_d[e] = et_q[e];
      unique case (et_q[e])
        ET_FREE: begin
          if (alloc) begin
            et_d[e] = ev_chain ? ET_CHAIN : ET_EVICT;
          end
        end
        ET_CHAIN: begin
          if (ending_all[pred_q[NumReqTrk+e]]) begin
            et_d[e] = ET_EVICT;
          end
        end
        ET_EVICT: begin
          if (sent) begin
            et_d[e] = ET_EVICT_WAIT;
          end
        end
        ET_EVICT_WAIT: begin
          if (rsp_me) begin
            et_d[e] = sf_rsp_i.par_err ? ET_DONE : ET_SNOOP;
          end
        end
        ET_SNOOP: begin
          if (!snp_busy_i[NumReqTrk+e]) begin
            et_d[e] = ET_FINAL;
          end
        end
        ET_FINAL: begin
          if (sent) begin
            et_d[e] = ET_FINAL_WAIT;
          end
        end
        ET_FINAL_WAIT: begin
          if (handover && (handover_ev == EvTrkW'(e))) begin
            et_d[e] = ET_DONE;
          end
        end
        default: begin
          et_d[e] = ET_FREE;
        end
      endcase
    end
  end

  // An eviction whose SF_EVICT found a parity error ends, and its requester answers with an error.
  always_comb begin
    ev_abort = '0;
    for (int unsigned e = 0; e < NumEvTrk; e++) begin
      if (rsp_evict && (rsp_ev == EvTrkW'(e)) && sf_rsp_i.par_err && (et_q[e] == ET_EVICT_WAIT))
      begin
        ev_abort[e_req_q[e]] = 1'b1;
      end
    end
  end

  // CHAINS
  always_comb begin
    tail_d = tail_q;
    for (int unsigned k = 0; k < NumTrk; k++) begin
      if ((adm_valid_i && adm_match[k]) || (victim && ev_match[k])) begin
        tail_d[k] = 1'b0;
      end
    end
    if (adm_valid_i) begin
      tail_d[HnTrkW'(free_idx_q)] = !(victim && ev_after_adm);
    end
    if (victim) begin
      tail_d[HnTrkW'(NumReqTrk)+HnTrkW'(e_new)] = 1'b1;
    end
  end

  // COUNTS AND FREE TRACKER
  logic [ReqTrkW:0] free_cnt_q;
  logic [NumAgents-1:0][ReqTrkW:0] count_q, count_d;
  logic [NumAgents-1:0] drained_q;
  logic [ReqTrkW-1:0] free_idx_d;
  logic [ReqTrkW-1:0] retire_agent_sel;

  // Free in the next cycle: free and not taken now, or retiring now. Taken from the current
  // state rather than the next one, which keeps the tracker events off this path.
  always_comb begin
    free_idx_d = '0;
    for (int t = NumReqTrk - 1; t >= 0; t--) begin
      if (((rt_q[t] == RT_FREE) && !(adm_valid_i && (free_idx_q == ReqTrkW'(t)))) || ending[t])
      begin
        free_idx_d = ReqTrkW'(t);
      end
    end
  end

  assign retire_agent_sel = retire_idx_q;

  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      count_d[a] = count_q[a];
      if (adm_valid_i && (adm_i.agent == AgentW'(a))) begin
        count_d[a] = count_d[a] + (ReqTrkW + 1)'(1);
      end
      if (retire_valid_q && (r_agent_q[retire_agent_sel] == AgentW'(a))) begin
        count_d[a] = count_d[a] - (ReqTrkW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        rt_q[t] <= RT_FREE;
      end
      for (int unsigned e = 0; e < NumEvTrk; e++) begin
        et_q[e] <= ET_FREE;
      end
      tail_q <= '0;
      r_perr_q <= '0;
      r_hold_q <= '0;
      r_wblock_q <= '0;
      free_idx_q <= '0;
      free_cnt_q <= (ReqTrkW + 1)'(NumReqTrk);
      count_q <= '0;
      drained_q <= '1;
    end else begin
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        rt_q[t] <= rt_d[t];
      end
      for (int unsigned e = 0; e < NumEvTrk; e++) begin
        et_q[e] <= et_d[e];
      end
      tail_q <= tail_d;
      r_perr_q <= r_perr_d;
      r_hold_q <= r_hold_d;
      r_wblock_q <= r_wblock_d;
      free_idx_q <= free_idx_d;
      free_cnt_q <= free_cnt_q - (ReqTrkW + 1)'(adm_valid_i) + (ReqTrkW + 1)'(retire_valid_q);
      count_q <= count_d;
      for (int unsigned a = 0; a < NumAgents; a++) begin
        drained_q[a] <= (count_d[a] == '0);
      end
    end
  end

  // Fields written when a tracker is taken
  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      laddr_q[free_idx_q] <= adm_i.laddr;
      pred_q[free_idx_q] <= adm_pred;
      r_agent_q[free_idx_q] <= adm_i.agent;
      r_agent_onehot_q[free_idx_q] <= NumAgents'(1) << adm_i.agent;
      r_kind_q[free_idx_q] <= adm_i.kind;
      r_txn_q[free_idx_q] <= adm_i.txn;
      r_apar_q[free_idx_q] <= adm_i.apar;
      r_range_q[free_idx_q] <= adm_i.range_err;
    end
    if (rsp_acq && (rt_q[rsp_trk] == RT_ACQ_WAIT) && sf_rsp_i.way_valid) begin
      r_way_q[rsp_trk] <= sf_rsp_i.way;
    end
    if (victim) begin
      r_ev_q[rsp_trk] <= e_new;
      laddr_q[HnTrkW'(NumReqTrk)+HnTrkW'(e_new)] <= sf_rsp_i.victim_laddr;
      pred_q[HnTrkW'(NumReqTrk)+HnTrkW'(e_new)] <= ev_pred;
      e_req_q[e_new] <= rsp_trk;
      e_way_q[e_new] <= sf_rsp_i.way;
    end
  end

  assign trk_free_o = free_cnt_q;
  assign trk_count_o = count_q;
  assign drained_o = drained_q;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_hold
    assign way_hold_o[t].valid = r_hold_q[t];
    assign way_hold_o[t].set = laddr_q[t][SetW-1:0];
    assign way_hold_o[t].way = r_way_q[t];
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_adm_free, adm_valid_i |-> (rt_q[free_idx_q] == RT_FREE))
  `CKB_ASSERT(a_adm_one_tail, $onehot0(adm_match))
  `CKB_ASSERT(a_ev_one_tail, victim |-> $onehot0(ev_match))
  `CKB_ASSERT(a_free_count, free_cnt_q <= (ReqTrkW + 1)'(NumReqTrk))
  `CKB_ASSERT(a_acq_result, rsp_acq |-> (rt_q[rsp_trk] == RT_ACQ_WAIT))
  `CKB_ASSERT(a_fin_result, rsp_fin |-> (rt_q[rsp_trk] == RT_FINAL_WAIT) ||
                                        (rt_q[rsp_trk] == RT_EVICT))
  `CKB_ASSERT(a_evict_result, rsp_evict |-> (sf_rsp_i.trk >= HnTrkW'(NumReqTrk)) &&
                                            (et_q[rsp_ev] == ET_EVICT_WAIT))
  `CKB_ASSERT(a_handover_pair, handover |-> (et_q[handover_ev] == ET_FINAL_WAIT) &&
                                            (e_req_q[handover_ev] == rsp_trk))
  `CKB_ASSERT(a_mrd_done, mrd_done_valid_i |-> (rt_q[mrd_done_trk_i] == RT_MEM_WAIT))
  `CKB_ASSERT(a_grant_room, grant_valid_o |-> room_i[AgentIdxW'(grant_agent_o)])
  `CKB_COVER(c_bypass_grant, bypass)
  `CKB_COVER(c_chain, adm_valid_i && adm_chain)
  `CKB_COVER(c_evict_behind_active, victim && ev_chain)
  `CKB_COVER(c_h5_wake, applied && (applied_hit_o[NumReqTrk-1:0] != '0))
  `CKB_COVER(c_held_for_set, held_by_set != '0)
  `CKB_COVER(c_held_in_h5, held_in_h5 != '0)

  // The agent's one-hot copy of every tracker in use matches its agent field
  for (genvar t = 0; t < NumReqTrk; t++) begin : g_agent_assert
    `CKB_ASSERT(a_agent_onehot,
                busy[t] |-> (r_agent_onehot_q[t] == (NumAgents'(1) << r_agent_q[t])))
  end

  // A sent report comes only for a grant given and not yet reported
  for (genvar a = 0; a < NumAgents; a++) begin : g_sent_assert
    `CKB_ASSERT(a_sent_given, (grant_sent_i[a] && !down_all[a]) |-> (given_q[a] != sent_q[a]))
  end
  // verilator lint_on SYNCASYNCNET

endmodule
