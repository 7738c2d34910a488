// Snoops of the transaction table: per tracker and agent to do, out and returned, one SNP a cycle.
module ckb_hn_trk_snp
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_trk_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumAgents-1:0] down_i,

    // holders to snoop, from an SFR_SNOOP or SF_EVICT result
    input logic                 load_valid_i,
    input logic [   HnTrkW-1:0] load_tag_i,
    input logic [NumAgents-1:0] load_todo_i,
    input logic                 load_owner_valid_i,
    input logic [   AgentW-1:0] load_owner_i,

    input logic [NumTrk-1:0] quiet_i,  // requester down: send nothing more, wait for no owner
    input logic [NumTrk-1:0][LineAddrW-1:0] laddr_i,

    // an SFR_APPLIED, with the active trackers of its line
    input logic              applied_valid_i,
    input logic [AgentW-1:0] applied_agent_i,
    input logic [NumTrk-1:0] applied_hit_i,

    input logic         [NumAgents-1:0] srsp_valid_i,
    input ckb_hn_srsp_t [NumAgents-1:0] srsp_i,

    output logic                 snp_valid_o,
    output logic    [AgentW-1:0] snp_agent_o,
    output ckb_hn_snp_t          snp_o,
    input  logic [NumAgents-1:0] snp_ready_i,
    input  logic [NumAgents-1:0] open_i,  // room at the port, registered

    output logic [NumTrk-1:0] busy_o,  // snoops to send, in the slice or out, or an owner wait
    output logic [NumTrk-1:0][NumAgents-1:0] ret_o,

    // answer or H5 wait held up by its agent while another request waits, agent one-hot
    input logic [NumReqTrk-1:0][NumAgents-1:0] held_i,
    input logic [NumAgents-1:0] rsp_wait_i,  // an answer to the agent waits for an RSP credit

    input logic tick_i,
    input logic [7:0] timeout_i,
    output logic [NumAgents-1:0] tag_fault_o,
    output logic [NumAgents-1:0] tmo_fault_o
);

  localparam int unsigned TagIdxW = $clog2(NumTrk);
  localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1;

  typedef struct packed {
    logic [AgentW-1:0] agent;
    logic [TxnW-1:0] tag;
  } snp_slot_t;

  logic [NumTrk-1:0][NumAgents-1:0] todo_q, todo_d;
  logic [NumTrk-1:0][NumAgents-1:0] out_q, out_d;
  logic [NumTrk-1:0][NumAgents-1:0] ret_q, ret_d;
  logic [NumTrk-1:0] view_q, view_d;
  logic [NumTrk-1:0][AgentW-1:0] owner_q, owner_d;
  logic [NumTrk-1:0] wait_q, wait_d;
  logic [NumTrk-1:0][7:0] age_q, age_d;
  logic [NumAgents-1:0] reported_q, reported_d;
  logic [NumReqTrk-1:0][NumAgents-1:0] held_q;
  logic [NumTrk-1:0] held_any;

  // RESPONSES
  // Registered first, so that the decode below starts from flops.
  logic [NumAgents-1:0] rsp_valid_q;
  logic [NumAgents-1:0] rsp_pending_q;
  logic [NumAgents-1:0][TxnW-1:0] rsp_tag_q;
  logic [NumAgents-1:0] rsp_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= srsp_valid_i & ~down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      rsp_pending_q[a] <= srsp_i[a].pending;
      rsp_tag_q[a] <= srsp_i[a].tag;
    end
  end

  // A response is good only when its tag names a tracker with a snoop out at that agent.
  always_comb begin
    rsp_ok = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if ((rsp_tag_q[a] == TxnW'(t)) && out_q[t][a]) begin
          rsp_ok[a] = 1'b1;
        end
      end
    end
  end

  assign tag_fault_o = rsp_valid_q & ~rsp_ok & ~down_i;

  // SNOOP PICK
  // Only agents whose port has room are picked, so a snoop held back by one agent's credits
  // waits in its tracker and never in the shared output slice.
  logic [NumAgents-1:0] avail;
  logic [NumTrk-1:0] pick_req;
  logic [NumTrk-1:0] pick_onehot;
  logic pick_valid;
  logic [NumTrk-1:0][AgentW-1:0] first_agent;
  logic slot_ready;
  logic pick_take;

  assign avail = open_i & ~down_i;

  for (genvar t = 0; t < NumTrk; t++) begin : g_first
    always_comb begin
      first_agent[t] = '0;
      for (int a = NumAgents - 1; a >= 0; a--) begin
        if (todo_q[t][a] && avail[a]) begin
          first_agent[t] = AgentW'(a);
        end
      end
    end
    assign pick_req[t] = ((todo_q[t] & avail) != '0) && !quiet_i[t];
  end

  // ROUND ROBIN IN TWO HALVES
  // Each half finds its first request above the pointer and its first request overall, and selects
  // the agent and tag of both. The halves' flags then choose one of the four. This gives the winner
  // and pointer of one round robin over all trackers, with the selects running beside the flags.
  localparam int unsigned HalfTrk = (NumTrk + 1) / 2;
  localparam int unsigned OutW = $bits(snp_slot_t);

  logic [2*HalfTrk-1:0] req_pad;
  snp_slot_t [2*HalfTrk-1:0] entry;
  logic [1:0][HalfTrk-1:0] mask_q, mask_d;  // requesters above the last winner
  logic [1:0][HalfTrk-1:0] masked_gnt;
  logic [1:0][HalfTrk-1:0] plain_gnt;
  logic [1:0] masked_any;
  logic [1:0] plain_any;
  snp_slot_t [1:0] masked_out;
  snp_slot_t [1:0] plain_out;
  logic [1:0] use_masked;
  logic [1:0] use_plain;
  logic [1:0][HalfTrk-1:0] won;
  snp_slot_t pick_out;

  assign req_pad = (2 * HalfTrk)'(pick_req);

  for (genvar t = 0; t < 2 * HalfTrk; t++) begin : g_entry
    if (t < NumTrk) begin : g_trk
      assign entry[t].agent = first_agent[t];
      assign entry[t].tag = TxnW'(t);
    end else begin : g_pad
      assign entry[t] = '0;
    end
  end

  // first request of each search
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [HalfTrk-1:0] req;
    logic [HalfTrk-1:0] masked_req;
    logic [HalfTrk-1:0] masked_below;
    logic [HalfTrk-1:0] plain_below;
    logic [OutW-1:0][HalfTrk-1:0] column;

    assign req = req_pad[h*HalfTrk+:HalfTrk];
    assign masked_req = req & mask_q[h];

    for (genvar i = 0; i < HalfTrk; i++) begin : g_bit
      if (i == 0) begin : g_first
        assign masked_below[i] = 1'b0;
        assign plain_below[i] = 1'b0;
      end else begin : g_rest
        assign masked_below[i] = (masked_req[i-1:0] != '0);
        assign plain_below[i] = (req[i-1:0] != '0);
      end
      assign masked_gnt[h][i] = masked_req[i] && !masked_below[i];
      assign plain_gnt[h][i] = req[i] && !plain_below[i];
    end

    assign masked_any[h] = (masked_req != '0);
    assign plain_any[h] = (req != '0);
    assign won[h] = (masked_gnt[h] & {HalfTrk{use_masked[h]}}) |
        (plain_gnt[h] & {HalfTrk{use_plain[h]}});

    // A winning half keeps the trackers above its winner, which are those with a request below
    // them in the winning search. A lower half that loses keeps none, an upper half all.
    always_comb begin
      mask_d[h] = mask_q[h];
      if (pick_take) begin
        if (use_masked[h]) begin
          mask_d[h] = masked_below;
        end else if (use_plain[h]) begin
          mask_d[h] = plain_below;
        end else begin
          mask_d[h] = (h == 0) ? '0 : '1;
        end
      end
    end

    for (genvar b = 0; b < OutW; b++) begin : g_out
      for (genvar i = 0; i < HalfTrk; i++) begin : g_col
        assign column[b][i] = entry[h*HalfTrk+i][b];
      end
      assign masked_out[h][b] = ((masked_gnt[h] & column[b]) != '0);
      assign plain_out[h][b] = ((plain_gnt[h] & column[b]) != '0);
    end
  end

  // choice among the four
  assign use_masked[0] = masked_any[0];
  assign use_masked[1] = !masked_any[0] && masked_any[1];
  assign use_plain[0] = !masked_any[0] && !masked_any[1];
  assign use_plain[1] = !masked_any[0] && !masked_any[1] && !plain_any[0];

  assign pick_valid = plain_any[0] || plain_any[1];
  assign pick_take = pick_valid && slot_ready;
  assign pick_onehot = NumTrk'(won);

  always_comb begin
    if (use_masked[0]) begin
      pick_out = masked_out[0];
    end else if (use_masked[1]) begin
      pick_out = masked_out[1];
    end else if (plain_any[0]) begin
      pick_out = plain_out[0];
    end else begin
      pick_out = plain_out[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // OUTPUT SLICE
  // Two entries, so that one snoop leaves each cycle while ready stays high. A snoop to an agent
  // whose link goes down is dropped here: the tracker already counts it as returned.
  // The entries hold the agent and tag only, and the line address is read from the tracker at the
  // output, which keeps the wide select off the pick. A tracker counts as busy while its snoop is
  // in the slice, so its line stays until the snoop leaves.
  logic main_valid_q;
  logic spare_valid_q;
  snp_slot_t main_q;
  snp_slot_t spare_q;
  logic [2**TagIdxW-1:0][LineAddrW-1:0] laddr_pad;
  logic main_take;
  logic main_drop;
  logic spare_drop;

  assign slot_ready = !spare_valid_q;
  assign main_take = main_valid_q && snp_ready_i[AgentIdxW'(main_q.agent)];
  assign main_drop = main_valid_q && down_i[AgentIdxW'(main_q.agent)];
  assign spare_drop = spare_valid_q && down_i[AgentIdxW'(spare_q.agent)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || main_take || main_drop) begin
        main_valid_q  <= (spare_valid_q && !spare_drop) || pick_take;
        spare_valid_q <= spare_valid_q && !spare_drop && pick_take;
      end else if (pick_take) begin
        spare_valid_q <= 1'b1;
      end else if (spare_drop) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || main_take || main_drop) begin
      main_q <= (spare_valid_q && !spare_drop) ? spare_q : pick_out;
      if (spare_valid_q && !spare_drop && pick_take) begin
        spare_q <= pick_out;
      end
    end else if (pick_take) begin
      spare_q <= pick_out;
    end
  end

  assign laddr_pad = (2**TagIdxW * LineAddrW)'(laddr_i);

  assign snp_valid_o = main_valid_q;
  assign snp_agent_o = main_q.agent;
  assign snp_o.tag = main_q.tag;
  assign snp_o.laddr = laddr_pad[TagIdxW'(main_q.tag)];

  // HELD ANSWERS
  // A held answer or H5 wait ages on the tracker's snoop age, which is idle while the tracker has
  // no snoops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_i;
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_held_any
    if (t < NumReqTrk) begin : g_req
      assign held_any[t] = (held_q[t] != '0);
    end else begin : g_ev
      assign held_any[t] = 1'b0;
    end
  end

  // PER TRACKER STATE
  logic timeout_on;
  logic [NumTrk-1:0] owner_stall;
  logic [NumTrk-1:0][7:0] owner_age_q, owner_age_d;

  assign timeout_on = (timeout_i != '0);

  for (genvar t = 0; t < NumTrk; t++) begin : g_trk
    logic load;
    logic [NumAgents-1:0] picked;
    logic [NumAgents-1:0] answered;
    logic [NumAgents-1:0] returned;
    logic [NumAgents-1:0] owner_pending;
    logic applied;

    assign load = load_valid_i && (load_tag_i == HnTrkW'(t));
    assign applied = applied_valid_i && applied_hit_i[t] && view_q[t] &&
        (owner_q[t] == applied_agent_i);

    for (genvar a = 0; a < NumAgents; a++) begin : g_agent
      logic hit;
      assign hit = rsp_valid_q[a] && (rsp_tag_q[a] == TxnW'(t)) && out_q[t][a];
      assign picked[a] = slot_ready && pick_onehot[t] && (first_agent[t] == AgentW'(a));
      assign answered[a] = hit;
      // Presence ends on either answer. Only PENDING from the owner in view keeps a wait.
      assign owner_pending[a] = hit && rsp_pending_q[a] && view_q[t] &&
          (owner_q[t] == AgentW'(a));
      assign returned[a] = hit && !owner_pending[a];
    end

    always_comb begin
      todo_d[t] = todo_q[t] & ~picked;
      out_d[t] = (out_q[t] | picked) & ~answered;
      ret_d[t] = ret_q[t] | returned;
      view_d[t] = view_q[t];
      owner_d[t] = owner_q[t];
      wait_d[t] = wait_q[t] || (owner_pending != '0);
      age_d[t] = age_q[t];
      owner_age_d[t] = owner_age_q[t];

      // owner's release applied, before or after its PENDING
      if (applied) begin
        view_d[t] = 1'b0;
        wait_d[t] = 1'b0;
      end

      // link-down: every snoop at the agent counts returned, its owner wait ends
      for (int a = 0; a < NumAgents; a++) begin
        if (down_i[a]) begin
          if (todo_q[t][a] || out_q[t][a]) begin
            ret_d[t][a] = 1'b1;
          end
          todo_d[t][a] = 1'b0;
          out_d[t][a] = 1'b0;
          if (view_q[t] && (owner_q[t] == AgentW'(a)) && wait_q[t]) begin
            wait_d[t] = 1'b0;
            ret_d[t][a] = 1'b1;
          end
        end
      end

      if (quiet_i[t]) begin
        todo_d[t] = '0;
        wait_d[t] = 1'b0;
      end

      // Age counts from the load, so a snoop held for want of room still times out.
      if (((todo_q[t] | out_q[t]) == '0) && !held_any[t]) begin
        age_d[t] = '0;
      end else if (tick_i && (age_q[t] != '1)) begin
        age_d[t] = age_q[t] + 8'd1;
      end

      // The owner wait has a count of its own, because the age may still run for other snoops.
      if (!owner_stall[t]) begin
        owner_age_d[t] = '0;
      end else if (tick_i && (owner_age_q[t] != '1)) begin
        owner_age_d[t] = owner_age_q[t] + 8'd1;
      end

      if (load) begin
        todo_d[t] = load_todo_i & ~down_i;
        out_d[t] = '0;
        ret_d[t] = load_todo_i & down_i;
        view_d[t] = load_owner_valid_i;
        owner_d[t] = load_owner_i;
        wait_d[t] = 1'b0;
        age_d[t] = '0;
      end
    end

    // owner wait while an answer to the owner finds no RSP credit
    assign owner_stall[t] = wait_q[t] && rsp_wait_i[AgentIdxW'(owner_q[t])];

    assign busy_o[t] = (todo_q[t] != '0) || (out_q[t] != '0) || wait_q[t] ||
        (main_valid_q && (main_q.tag == TxnW'(t))) || (spare_valid_q && (spare_q.tag == TxnW'(t)));
    assign ret_o[t]  = ret_q[t];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q  <= '0;
      out_q   <= '0;
      ret_q   <= '0;
      view_q  <= '0;
      owner_q <= '0;
      wait_q  <= '0;
      age_q   <= '0;
      owner_age_q <= '0;
    end else begin
      todo_q  <= todo_d;
      out_q   <= out_d;
      ret_q   <= ret_d;
      view_q  <= view_d;
      owner_q <= owner_d;
      wait_q  <= wait_d;
      age_q   <= age_d;
      owner_age_q <= owner_age_d;
    end
  end

  // TIMEOUT
  // The silent agents of every tracker past the limit are reported once each, until their link
  // goes down. An agent is silent when its snoop is out, or still to send while its port has no
  // room. A snoop that waits only for its turn at the picker is not the agent's fault.
  // A held answer past the limit reports its own agent in the same way. An owner wait past the
  // limit reports the owner a cycle later, which keeps its merge off the report's path.
  logic [NumAgents-1:0] silent;
  logic [NumAgents-1:0] late_out;
  logic [NumAgents-1:0] late_todo;
  logic [NumAgents-1:0] late_held;
  logic [NumAgents-1:0] late_owner;
  logic [NumAgents-1:0] late_owner_q;

  always_comb begin
    late_out  = '0;
    late_todo = '0;
    late_held = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (timeout_on && (age_q[t] >= timeout_i)) begin
        late_out  = late_out | out_q[t];
        late_todo = late_todo | todo_q[t];
      end
    end
    for (int t = 0; t < NumReqTrk; t++) begin
      if (timeout_on && (age_q[t] >= timeout_i)) begin
        late_held = late_held | held_q[t];
      end
    end
  end

  always_comb begin
    late_owner = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (timeout_on && owner_stall[t] && (owner_age_q[t] >= timeout_i)) begin
        late_owner[AgentIdxW'(owner_q[t])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_owner_q <= '0;
    end else begin
      late_owner_q <= late_owner & ~down_i;
    end
  end

  // Room is applied once per agent after the merge, which keeps the load on its flops low.
  assign silent = late_out | (late_todo & ~open_i) | late_held | late_owner_q;

  assign tmo_fault_o = silent & ~reported_q & ~down_i;
  assign reported_d  = (reported_q | tmo_fault_o) & ~down_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else begin
      reported_q <= reported_d;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic [NumAgents-1:0] todo_any;  // read by a cover only
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    todo_any = '0;
    for (int t = 0; t < NumTrk; t++) begin
      todo_any = todo_any | todo_q[t];
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_snp_hold, (snp_valid_o && !snp_ready_i[AgentIdxW'(snp_agent_o)] && !down_i[AgentIdxW'(snp_agent_o)]) |=>
                          snp_valid_o)
  `CKB_ASSERT(a_snp_stable, (snp_valid_o && !snp_ready_i[AgentIdxW'(snp_agent_o)] && !down_i[AgentIdxW'(snp_agent_o)]) |=>
                            $stable(snp_o))
  `CKB_ASSERT(a_load_tag, load_valid_i |-> (load_tag_i < HnTrkW'(NumTrk)))
  `CKB_ASSERT(a_load_idle, load_valid_i |-> (out_q[TagIdxW'(load_tag_i)] == '0))
  `CKB_ASSERT(a_todo_out_apart, (todo_q & out_q) == '0)
  `CKB_ASSERT(a_pick_room, pick_take |-> open_i[AgentIdxW'(pick_out.agent)])
  `CKB_ASSERT(a_pick_onehot, $onehot0(pick_onehot))
  `CKB_ASSERT(a_pick_in_req, (pick_onehot & ~pick_req) == '0)
  `CKB_ASSERT(a_pick_tag, pick_valid |-> pick_onehot[TagIdxW'(pick_out.tag)])
  `CKB_ASSERT(a_wait_in_view, (wait_q & ~view_q) == '0)
  `CKB_COVER(c_timeout, tmo_fault_o != '0)
  `CKB_COVER(c_tag_fault, tag_fault_o != '0)
  `CKB_COVER(c_pending_owner, wait_q != '0)
  `CKB_COVER(c_pick_passes_full_agent, pick_take && ((todo_any & ~open_i & ~down_i) != '0))
  `CKB_COVER(c_timeout_before_send, (tmo_fault_o & ~open_i) != '0)
  `CKB_COVER(c_owner_timeout, (tmo_fault_o & late_owner_q) != '0)
  // verilator lint_on SYNCASYNCNET

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_held_assert
    `CKB_ASSERT(a_held_onehot, $onehot0(held_q[t]))
    `CKB_ASSERT(a_held_no_snoop, (held_q[t] != '0) |-> ((todo_q[t] | out_q[t]) == '0))
  end

endmodule
