// Admission, cap and progress properties of the ingress scheduler, bound to its ports.
module ckb_hn_arb_props
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4,
    parameter int unsigned TurnBound = NumAgents + 1,  // eligible cycles an agent waits at most
    localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumAgents-1:0]            up_i,
    input logic        [NumAgents-1:0]            acq_valid_i,
    input ckb_hn_req_t [NumAgents-1:0]            acq_i,
    input logic        [NumAgents-1:0]            acq_ready_i,
    input logic        [NumAgents-1:0]            rel_valid_i,
    input ckb_hn_req_t [NumAgents-1:0]            rel_i,
    input logic        [NumAgents-1:0]            rel_ready_i,
    input logic        [NumAgents-1:0]            lock_valid_i,
    input logic        [NumAgents-1:0]            lock_ready_i,
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_cap_next_i,
    input logic        [    ReqTrkW:0]            trk_free_i,
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_count_i,
    input logic                                   wr_free_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_cap_next_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_count_i,
    input logic                                   adm_acq_valid_i,
    input ckb_hn_req_t                            adm_acq_i,
    input logic                                   adm_rel_valid_i,
    input ckb_hn_req_t                            adm_rel_i,
    input logic                                   rel_room_i
);

`ifdef FORMAL
  `define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) !rst_ni || !(cond) || (prop));
`else
  `define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (prop)) \
    else $error("%m: %s", `"name`");
`endif

  // TAKES AT THE QUEUE HEADS
  logic [NumAgents-1:0] acq_take, rel_take, lock_take, wl_take;
  logic [AgentIdxW-1:0] acq_agent, rel_agent;
  logic acq_any, rel_any, wl_any;

  assign acq_take  = acq_valid_i & acq_ready_i;
  assign rel_take  = rel_valid_i & rel_ready_i;
  assign lock_take = lock_valid_i & lock_ready_i;

  always_comb begin
    acq_agent = '0;
    rel_agent = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      wl_take[a] = rel_take[a] && (rel_i[a].kind == KIND_WR_LINE);
      if (acq_take[a]) begin
        acq_agent = AgentIdxW'(a);
      end
      if (rel_take[a]) begin
        rel_agent = AgentIdxW'(a);
      end
    end
  end

  assign acq_any = (acq_take != '0);
  assign rel_any = (rel_take != '0);
  assign wl_any  = (wl_take != '0);

  // admissions in flight, which the table's counts do not show yet
  logic acq_any_q, rel_any_q, wl_any_q;
  logic [AgentIdxW-1:0] acq_agent_q, rel_agent_q;
  ckb_hn_req_t acq_q, rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_any_q <= 1'b0;
      rel_any_q <= 1'b0;
      wl_any_q <= 1'b0;
      acq_agent_q <= '0;
      rel_agent_q <= '0;
      acq_q <= '0;
      rel_q <= '0;
    end else begin
      acq_any_q <= acq_any;
      rel_any_q <= rel_any;
      wl_any_q <= wl_any;
      acq_agent_q <= acq_agent;
      rel_agent_q <= rel_agent;
      acq_q <= acq_i[acq_agent];
      rel_q <= rel_i[rel_agent];
    end
  end

  // ONE OF EACH CLASS PER CYCLE, FROM AGENTS WHOSE LINK IS UP
  `CKB_PROP(p_arb_one_acq, 1'b1, (acq_take & (acq_take - 1'b1)) == '0)
  `CKB_PROP(p_arb_one_rel, 1'b1, (rel_take & (rel_take - 1'b1)) == '0)
  `CKB_PROP(p_arb_one_lock, 1'b1, (lock_take & (lock_take - 1'b1)) == '0)
  `CKB_PROP(p_arb_up, 1'b1, ((acq_take | rel_take | lock_take) & ~up_i) == '0)

  // ADMISSIONS
  // Each take is admitted in the next cycle, with the agent it came from
  `CKB_PROP(p_arb_adm_acq, 1'b1, adm_acq_valid_i == acq_any_q)
  `CKB_PROP(p_arb_adm_rel, 1'b1, adm_rel_valid_i == rel_any_q)

  logic acq_same, rel_same;

  assign acq_same = (adm_acq_i.agent == AgentW'(acq_agent_q)) && (adm_acq_i.kind == acq_q.kind) &&
      (adm_acq_i.txn == acq_q.txn) && (adm_acq_i.laddr == acq_q.laddr);
  assign rel_same = (adm_rel_i.agent == AgentW'(rel_agent_q)) && (adm_rel_i.kind == rel_q.kind) &&
      (adm_rel_i.txn == rel_q.txn) && (adm_rel_i.laddr == rel_q.laddr);

  `CKB_PROP(p_arb_adm_acq_same, adm_acq_valid_i, acq_same)
  `CKB_PROP(p_arb_adm_rel_same, adm_rel_valid_i, rel_same)

  // CAPS AND FREE ENTRIES
  // An acquire is taken only while its agent, counting the admission in flight, is under its cap
  // and a tracker is free beyond that admission. The cap of a cycle is the value that the register
  // file showed for it a cycle ahead, which is its register from the cycle after the write.
  logic [NumAgents-1:0][ReqTrkW:0] trk_cap;
  logic [NumAgents-1:0][ WrEntW:0] wr_cap;

  always_ff @(posedge clk_i) begin
    trk_cap <= trk_cap_next_i;
    wr_cap  <= wr_cap_next_i;
  end

  logic [NumAgents-1:0][ReqTrkW+1:0] held, held_seen_q;
  logic [NumAgents-1:0][WrEntW+1:0] wr_held, wr_seen_q;
  logic [ReqTrkW+1:0] free_left;
  logic [NumAgents-1:0] acq_eligible, rel_eligible;

  always_comb begin
    free_left = (ReqTrkW + 2)'(trk_free_i) - (ReqTrkW + 2)'(adm_acq_valid_i);
    for (int unsigned a = 0; a < NumAgents; a++) begin
      held[a] = (ReqTrkW + 2)'(trk_count_i[a]) +
          (ReqTrkW + 2)'(adm_acq_valid_i && (adm_acq_i.agent == AgentW'(a)));
      acq_eligible[a] = up_i[a] && acq_valid_i[a] &&
          (held_seen_q[a] < (ReqTrkW + 2)'(trk_cap[a])) &&
          (trk_free_i > (ReqTrkW + 1)'(adm_acq_valid_i));
      wr_held[a] = (WrEntW + 2)'(wr_count_i[a]) +
          (WrEntW + 2)'(wl_any_q && (rel_agent_q == AgentIdxW'(a)));
      rel_eligible[a] = up_i[a] && rel_valid_i[a] && rel_room_i &&
          ((rel_i[a].kind != KIND_WR_LINE) ||
           (wr_free_i && !wl_any_q && (wr_seen_q[a] < (WrEntW + 2)'(wr_cap[a]))));
    end
  end

  // A tracker or write entry freed in a cycle serves its agent from the next cycle on, so an
  // agent's head could be taken while it held fewer than its cap in the cycle before, counting the
  // takes of that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_seen_q <= '0;
      wr_seen_q   <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        held_seen_q[a] <= held[a] + (ReqTrkW + 2)'(acq_take[a]);
        wr_seen_q[a]   <= wr_held[a] + (WrEntW + 2)'(wl_take[a]);
      end
    end
  end

  `CKB_PROP(p_arb_cap, acq_any, held[acq_agent] < (ReqTrkW + 2)'(trk_cap[acq_agent]))
  `CKB_PROP(p_arb_free, acq_any, trk_free_i > (ReqTrkW + 1)'(adm_acq_valid_i))
  `CKB_PROP(p_arb_wr_gap, wl_any, wr_free_i && !wl_any_q)
  `CKB_PROP(p_arb_wr_cap, wl_any, wr_held[rel_agent] < (WrEntW + 2)'(wr_cap[rel_agent]))
  `CKB_PROP(p_arb_rel_room, rel_any, rel_room_i)

  // PROGRESS
  // Counted in cycles in which the agent's head could be taken. Served in order of last service,
  // every other agent goes at most once before it.
  for (genvar a = 0; a < NumAgents; a++) begin : g_turn
    logic [7:0] acq_wait_q, rel_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acq_wait_q <= '0;
        rel_wait_q <= '0;
      end else begin
        if (acq_take[a] || !acq_valid_i[a] || !up_i[a]) begin
          acq_wait_q <= '0;
        end else if (acq_eligible[a] && (acq_wait_q != 8'hFF)) begin
          acq_wait_q <= acq_wait_q + 1'b1;
        end
        if (rel_take[a] || !rel_valid_i[a] || !up_i[a]) begin
          rel_wait_q <= '0;
        end else if (rel_eligible[a] && (rel_wait_q != 8'hFF)) begin
          rel_wait_q <= rel_wait_q + 1'b1;
        end
      end
    end

    `CKB_PROP(p_arb_acq_turn, 1'b1, acq_wait_q < 8'(TurnBound))
    `CKB_PROP(p_arb_rel_turn, 1'b1, rel_wait_q < 8'(TurnBound))
  end

  `undef CKB_PROP

endmodule

bind ckb_hn_arb ckb_hn_arb_props #(
    .NumAgents(NumAgents)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .up_i           (up_i),
    .acq_valid_i    (acq_valid_i),
    .acq_i          (acq_i),
    .acq_ready_i    (acq_ready_o),
    .rel_valid_i    (rel_valid_i),
    .rel_i          (rel_i),
    .rel_ready_i    (rel_ready_o),
    .lock_valid_i   (lock_valid_i),
    .lock_ready_i   (lock_ready_o),
    .trk_cap_next_i (trk_cap_next_i),
    .trk_free_i     (trk_free_i),
    .trk_count_i    (trk_count_i),
    .wr_free_i      (wr_free_i),
    .wr_cap_next_i  (wr_cap_next_i),
    .wr_count_i     (wr_count_i),
    .adm_acq_valid_i(adm_acq_valid_o),
    .adm_acq_i      (adm_acq_o),
    .adm_rel_valid_i(adm_rel_valid_o),
    .adm_rel_i      (adm_rel_o),
    .rel_room_i     (rel_room_i)
);
