// Ingress scheduler: one acquire and one release-class admission per cycle, lock messages onward.
module ckb_hn_arb
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumAgents-1:0] up_i,

    // QUEUE HEADS OF THE PORTS
    input  logic             [NumAgents-1:0] acq_valid_i,
    input  ckb_hn_req_t      [NumAgents-1:0] acq_i,
    output logic             [NumAgents-1:0] acq_ready_o,
    input  logic             [NumAgents-1:0] rel_valid_i,
    input  ckb_hn_req_t      [NumAgents-1:0] rel_i,
    output logic             [NumAgents-1:0] rel_ready_o,
    output logic             [   WrEntW-1:0] rel_entry_o,
    input  logic             [NumAgents-1:0] lock_valid_i,
    input  ckb_hn_lock_msg_t [NumAgents-1:0] lock_i,
    output logic             [NumAgents-1:0] lock_ready_o,

    // CONFIGURATION AND TABLE STATE
    // verilator lint_off UNUSEDSIGNAL
    input ckb_hn_cfg_t                            cfg_i,            // range and lock window only
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_cap_next_i,   // caps from the next cycle on
    input logic        [    ReqTrkW:0]            trk_free_i,
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_count_i,
    input logic                                   wr_free_i,
    input logic        [   WrEntW-1:0]            wr_free_entry_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_cap_next_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_count_i,

    // ADMISSIONS
    output logic                     adm_acq_valid_o,
    output ckb_hn_req_t              adm_acq_o,
    output logic                     adm_rel_valid_o,
    output ckb_hn_req_t              adm_rel_o,
    output logic        [WrEntW-1:0] adm_rel_entry_o,

    // LOCK UNIT
    output logic             lock_msg_valid_o,
    output ckb_hn_lock_msg_t lock_msg_o,
    input  logic             lock_msg_ready_i,

    output ckb_hn_fault_t fault_o,

    // The table's release queue has room for the admission in flight and one more
    input logic rel_room_i
);

  localparam int unsigned IdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1;
  localparam int unsigned CapW = ReqTrkW + 2;  // count plus two without overflow
  localparam int unsigned WrCapW = WrEntW + 1;  // count plus one without overflow

  // RANGE CLASSIFICATION
  // Each head is classified beside the pick, so the compares stay off the rotation's path.
  logic [NumAgents-1:0] acq_range_err;
  logic [NumAgents-1:0] rel_range_err;

  logic [NumAgents-1:0][PageNumW-1:0] acq_page;
  logic [NumAgents-1:0][PageNumW-1:0] rel_page;

  function automatic logic range_err(
      input logic [PageNumW-1:0] page, input logic [PageNumW-1:0] range_base,
      input logic [PageNumW-1:0] range_limit, input logic [PageNumW-1:0] lock_base,
      input logic [PageNumW-1:0] lock_limit);
    logic outside;
    logic in_lock_window;
    outside = (page < range_base) || (page > range_limit);
    in_lock_window = (page >= lock_base) && (page <= lock_limit);
    return outside || in_lock_window;
  endfunction

  for (genvar a = 0; a < NumAgents; a++) begin : g_range
    assign acq_page[a] = acq_i[a].laddr[LineAddrW-1-:PageNumW];
    assign rel_page[a] = rel_i[a].laddr[LineAddrW-1-:PageNumW];
    assign acq_range_err[a] = range_err(
        acq_page[a], cfg_i.range_base, cfg_i.range_limit, cfg_i.lock_base, cfg_i.lock_limit
    );
    assign rel_range_err[a] = range_err(
        rel_page[a], cfg_i.range_base, cfg_i.range_limit, cfg_i.lock_base, cfg_i.lock_limit
    );
  end

  // ACQUIRE
  // The table's counts lag by the admission in the register, so that one is counted here. The
  // cap check is registered a cycle early with the grant of that cycle counted too, which leaves
  // a tracker freed in that cycle to the next admission and keeps the compare off the pick. It
  // compares with the cap of the cycle it is used in, which the register file shows a cycle ahead.
  logic                        adm_acq_valid_q;
  ckb_hn_req_t                 adm_acq_q;
  logic                        trk_avail;
  logic        [NumAgents-1:0] cap_ok_q;
  logic        [NumAgents-1:0] cap_ok_d;
  logic        [NumAgents-1:0] acq_req;
  logic        [NumAgents-1:0] acq_gnt;
  logic        [     IdxW-1:0] acq_gnt_idx;
  logic                        acq_gnt_valid;
  ckb_hn_req_t                 acq_pick;
  logic                        acq_pick_err;

  assign trk_avail = (trk_free_i > (ReqTrkW + 1)'(adm_acq_valid_q));

  for (genvar a = 0; a < NumAgents; a++) begin : g_cap
    logic [CapW-1:0] count;
    logic [CapW-1:0] cap;
    logic [2:0] below;  // count plus 0, 1 or 2 is below the cap
    logic prior;
    logic granted;

    assign count    = CapW'(trk_count_i[a]);
    assign cap      = CapW'(trk_cap_next_i[a]);
    assign below[0] = (count < cap);
    assign below[1] = (count + CapW'(1) < cap);
    assign below[2] = (count + CapW'(2) < cap);
    assign prior    = adm_acq_valid_q && (adm_acq_q.agent == AgentW'(a));
    assign granted  = acq_gnt[a];

    always_comb begin
      unique case ({
        prior, granted
      })
        2'b00:   cap_ok_d[a] = below[0];
        2'b11:   cap_ok_d[a] = below[2];
        default: cap_ok_d[a] = below[1];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_ok_q <= '0;
    end else begin
      cap_ok_q <= cap_ok_d;
    end
  end

  assign acq_req = up_i & acq_valid_i & cap_ok_q & {NumAgents{trk_avail}};
  assign acq_gnt_valid = (acq_req != '0);

  always_comb begin
    acq_gnt_idx = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (acq_gnt[a]) begin
        acq_gnt_idx = IdxW'(a);
      end
    end
  end

  always_comb begin
    acq_pick     = '0;
    acq_pick_err = 1'b0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      acq_pick |= acq_i[a] & {$bits(ckb_hn_req_t) {acq_gnt[a]}};
      acq_pick_err |= acq_range_err[a] && acq_gnt[a];
    end
    acq_pick.range_err = acq_pick_err;
  end

  assign acq_ready_o = acq_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_acq_valid_q <= 1'b0;
    end else begin
      adm_acq_valid_q <= acq_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_gnt_valid) begin
      adm_acq_q <= acq_pick;
    end
  end

  assign adm_acq_valid_o = adm_acq_valid_q;
  assign adm_acq_o       = adm_acq_q;

  // RELEASE CLASS
  // A write-line needs a free write entry, and none is taken right after a write-line, because
  // the table's free entry does not yet show that admission. It also needs its agent below that
  // agent's write cap.
  logic                                    adm_rel_valid_q;
  ckb_hn_req_t                             adm_rel_q;
  logic        [   WrEntW-1:0]             adm_rel_entry_q;
  logic                                    adm_wl_q;
  logic                                    wl_ok;
  logic        [NumAgents-1:0]             is_wl;
  logic        [NumAgents-1:0]             rel_req;
  logic        [NumAgents-1:0]             rel_gnt;
  logic        [     IdxW-1:0]             rel_gnt_idx;
  logic                                    rel_gnt_valid;
  ckb_hn_req_t                             rel_pick;
  logic                                    rel_pick_err;
  logic                                    rel_pick_wl;

  logic        [NumAgents-1:0]             wr_cap_ok_q;
  logic        [NumAgents-1:0]             wr_cap_ok_d;
  logic        [NumAgents-1:0][WrCapW-1:0] wr_held;
  logic        [NumAgents-1:0][WrCapW-1:0] wr_limit;
  logic        [NumAgents-1:0]             wl_prior;
  logic        [NumAgents-1:0]             wl_granted;

  assign wl_ok = wr_free_i && !adm_wl_q;

  for (genvar a = 0; a < NumAgents; a++) begin : g_rel
    assign is_wl[a] = (rel_i[a].kind == KIND_WR_LINE);
    assign rel_req[a] = up_i[a] && rel_valid_i[a] && rel_room_i &&
                        (!is_wl[a] || (wl_ok && wr_cap_ok_q[a]));
  end

  // Write caps, checked as the tracker caps are. Write-lines are never granted in two cycles in a
  // row, so at most one of the write-line in the register and the one granted now is counted.
  for (genvar a = 0; a < NumAgents; a++) begin : g_wr_cap
    logic [1:0] below;  // count plus 0 or 1 is below the cap

    assign wr_held[a] = WrCapW'(wr_count_i[a]);
    assign wr_limit[a] = WrCapW'(wr_cap_next_i[a]);
    assign below[0] = (wr_held[a] < wr_limit[a]);
    assign below[1] = (wr_held[a] + WrCapW'(1) < wr_limit[a]);
    assign wl_prior[a] = adm_wl_q && (adm_rel_q.agent == AgentW'(a));
    assign wl_granted[a] = rel_gnt[a] && is_wl[a];
    assign wr_cap_ok_d[a] = (wl_prior[a] || wl_granted[a]) ? below[1] : below[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cap_ok_q <= '0;
    end else begin
      wr_cap_ok_q <= wr_cap_ok_d;
    end
  end

  // SERVICE ORDER
  // Each class goes to its waiting agent served least recently rather than in rotation, so a head
  // that waits goes before every agent served after it. A rotation can pass a head in every cycle
  // in which it could be taken if it cannot be taken in the cycles between, as a write-line that
  // finds a write entry free only in every second cycle, or an acquire whose cap is lowered and
  // raised again. One bit per pair of agents and class is set while the lower one goes first. The
  // agent served goes behind every other, so the pairs keep a total order.
  localparam int unsigned ClassAcq = 0;
  localparam int unsigned ClassRel = 1;

  logic [1:0][NumAgents-1:0] class_req;
  logic [1:0][NumAgents-1:0] class_gnt;

  assign class_req[ClassAcq] = acq_req;
  assign class_req[ClassRel] = rel_req;
  assign acq_gnt = class_gnt[ClassAcq];
  assign rel_gnt = class_gnt[ClassRel];

  for (genvar c = 0; c < 2; c++) begin : g_order
    logic [NumAgents-1:0][NumAgents-1:0] ahead;  // bit b of row a set while a goes first

    for (genvar a = 0; a < NumAgents; a++) begin : g_row
      for (genvar b = 0; b < NumAgents; b++) begin : g_pair
        if (a < b) begin : g_bit
          logic first_q;

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              first_q <= 1'b1;
            end else if (class_gnt[c][a] || class_gnt[c][b]) begin
              first_q <= class_gnt[c][b];
            end
          end

          assign ahead[a][b] = first_q;
          assign ahead[b][a] = !first_q;
        end else if (a == b) begin : g_self
          assign ahead[a][b] = 1'b1;
        end
      end

      // An agent is served when no requesting agent goes before it
      assign class_gnt[c][a] = class_req[c][a] && ((class_req[c] & ~ahead[a]) == '0);
    end
  end

  assign rel_gnt_valid = (rel_req != '0);

  always_comb begin
    rel_gnt_idx = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (rel_gnt[a]) begin
        rel_gnt_idx = IdxW'(a);
      end
    end
  end

  always_comb begin
    rel_pick     = '0;
    rel_pick_err = 1'b0;
    rel_pick_wl  = 1'b0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      rel_pick |= rel_i[a] & {$bits(ckb_hn_req_t) {rel_gnt[a]}};
      rel_pick_err |= rel_range_err[a] && rel_gnt[a];
      rel_pick_wl |= is_wl[a] && rel_gnt[a];
    end
    rel_pick.range_err = rel_pick_err;
  end

  assign rel_ready_o = rel_gnt;
  assign rel_entry_o = wr_free_entry_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_rel_valid_q <= 1'b0;
      adm_wl_q        <= 1'b0;
    end else begin
      adm_rel_valid_q <= rel_gnt_valid;
      adm_wl_q        <= rel_pick_wl;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_gnt_valid) begin
      adm_rel_q       <= rel_pick;
      adm_rel_entry_q <= wr_free_entry_i;
    end
  end

  assign adm_rel_valid_o = adm_rel_valid_q;
  assign adm_rel_o       = adm_rel_q;
  assign adm_rel_entry_o = adm_rel_entry_q;

  // LOCK MESSAGES
  logic                             lock_in_ready;
  logic             [NumAgents-1:0] lock_req;
  logic             [NumAgents-1:0] lock_gnt;
  logic             [     IdxW-1:0] lock_gnt_idx;
  logic                             lock_gnt_valid;
  ckb_hn_lock_msg_t                 lock_pick;

  assign lock_req = up_i & lock_valid_i & {NumAgents{lock_in_ready}};

  ckb_rr_arb #(
      .N(NumAgents)
  ) u_lock_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lock_req),
      .advance_i  (lock_gnt_valid),
      .gnt_o      (lock_gnt),
      .gnt_idx_o  (lock_gnt_idx),
      .gnt_valid_o(lock_gnt_valid)
  );

  always_comb begin
    lock_pick = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      lock_pick |= lock_i[a] & {$bits(ckb_hn_lock_msg_t) {lock_gnt[a]}};
    end
  end

  assign lock_ready_o = lock_gnt;

  // The slice cuts the lock unit's ready off the ports' queue pointers.
  ckb_skid #(
      .Width($bits(ckb_hn_lock_msg_t))
  ) u_lock_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lock_gnt_valid),
      .in_ready_o (lock_in_ready),
      .in_data_i  (lock_pick),
      .out_valid_o(lock_msg_valid_o),
      .out_ready_i(lock_msg_ready_i),
      .out_data_o (lock_msg_o)
  );

  // RANGE FAULTS
  // One report per cycle, the two classes alternating when both wait. A class that waits keeps
  // one report, and a further error of that class in the meantime is folded into it.
  logic          [1:0]             range_event;
  logic          [1:0][AgentW-1:0] range_event_agent;
  logic          [1:0]             range_pend_q;
  logic          [1:0][AgentW-1:0] range_agent_q;
  logic          [1:0]             range_cand;
  logic          [1:0][AgentW-1:0] range_cand_agent;
  logic          [1:0]             range_gnt;
  logic                            range_turn_q;
  ckb_hn_fault_t                   fault_q;
  ckb_hn_fault_t                   fault_d;

  assign range_event[0]       = adm_acq_valid_q && adm_acq_q.range_err;
  assign range_event[1]       = adm_rel_valid_q && adm_rel_q.range_err;
  assign range_event_agent[0] = adm_acq_q.agent;
  assign range_event_agent[1] = adm_rel_q.agent;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      range_cand[c]       = range_pend_q[c] || range_event[c];
      range_cand_agent[c] = range_pend_q[c] ? range_agent_q[c] : range_event_agent[c];
    end

    range_gnt = range_cand;
    if (range_cand == 2'b11) begin
      range_gnt = range_turn_q ? 2'b10 : 2'b01;
    end

    fault_d = '0;
    for (int unsigned c = 0; c < 2; c++) begin
      if (range_gnt[c]) begin
        fault_d.valid = 1'b1;
        fault_d.code  = HFC_RANGE;
        fault_d.index = 8'(range_cand_agent[c]);
      end
    end
    // A range error of a class whose earlier one still waits is dropped, and marked as lost
    fault_d.lost = (range_event & range_pend_q & ~range_gnt) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_pend_q  <= '0;
      range_agent_q <= '0;
      range_turn_q  <= 1'b0;
      fault_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (range_gnt[c]) begin
          range_pend_q[c]  <= range_pend_q[c] && range_event[c];
          range_agent_q[c] <= range_event_agent[c];
        end else begin
          range_pend_q[c]  <= range_cand[c];
          range_agent_q[c] <= range_cand_agent[c];
        end
      end
      if (range_cand == 2'b11) begin
        range_turn_q <= !range_turn_q;
      end
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_agents_range, (NumAgents >= 1) && (NumAgents <= MaxAgents))
  `CKB_ASSERT(a_acq_onehot, $onehot0(acq_gnt))
  `CKB_ASSERT(a_rel_onehot, $onehot0(rel_gnt))
  `CKB_ASSERT(a_rel_served, rel_gnt_valid |-> (rel_gnt != '0))
  `CKB_ASSERT(a_lock_onehot, $onehot0(lock_gnt))
  `CKB_ASSERT(a_acq_grant_valid, (acq_gnt & ~(acq_valid_i & up_i)) == '0)
  `CKB_ASSERT(a_rel_grant_valid, (rel_gnt & ~(rel_valid_i & up_i)) == '0)
  `CKB_ASSERT(a_lock_grant_valid, (lock_gnt & ~(lock_valid_i & up_i)) == '0)
  `CKB_ASSERT(a_acq_needs_tracker, acq_gnt_valid |-> (trk_free_i != '0))
  `CKB_ASSERT(a_wl_needs_entry, (rel_gnt_valid && rel_pick_wl) |-> wr_free_i)
  `CKB_ASSERT(a_wl_spacing, adm_wl_q |-> !(rel_gnt_valid && rel_pick_wl))
  // The table's count and the write-line in the register stay below the cap of their cycle
  for (genvar a = 0; a < NumAgents; a++) begin : g_wr_cap_checks
    `CKB_ASSERT(a_wl_below_cap,
                wl_granted[a] |-> ((wr_held[a] + WrCapW'(wl_prior[a])) < $past(wr_limit[a])))
    `CKB_ASSERT(a_wl_count_max, wr_count_i[a] <= (WrEntW + 1)'(NumWrEnt))
  end
  `CKB_ASSERT(a_acq_agent, acq_gnt_valid |-> (acq_pick.agent == AgentW'(acq_gnt_idx)))
  `CKB_ASSERT(a_rel_agent, rel_gnt_valid |-> (rel_pick.agent == AgentW'(rel_gnt_idx)))
  `CKB_ASSERT(a_lock_agent, lock_gnt_valid |-> (lock_pick.agent == AgentW'(lock_gnt_idx)))
  `CKB_ASSERT(
      a_rel_class,
      rel_gnt_valid |-> ((rel_pick.kind == KIND_WR_LINE) || (rel_pick.kind == KIND_RELEASE)))
  `CKB_ASSERT(
      a_acq_class,
      acq_gnt_valid |-> ((acq_pick.kind != KIND_WR_LINE) && (acq_pick.kind != KIND_RELEASE)))
  `CKB_ASSERT_HANDSHAKE(a_lock_msg_hs, lock_msg_valid_o, lock_msg_ready_i, lock_msg_o)
  `CKB_COVER(c_both_admissions, acq_gnt_valid && rel_gnt_valid)
  `CKB_COVER(c_cap_limits, (up_i & acq_valid_i & ~cap_ok_q) != '0)
  `CKB_COVER(c_inflight_counted,
             adm_acq_valid_q && (trk_free_i == (ReqTrkW + 1)'(1)) && ((up_i & acq_valid_i) != '0))
  `CKB_COVER(c_wl_held_back, adm_wl_q && ((up_i & rel_valid_i & is_wl) != '0))
  `CKB_COVER(c_wr_cap_limits, wl_ok && ((up_i & rel_valid_i & is_wl & ~wr_cap_ok_q) != '0))
  `CKB_COVER(c_range_both, range_event == 2'b11)
  `CKB_COVER(c_lock_stalled, lock_msg_valid_o && !lock_msg_ready_i)
  // verilator lint_on SYNCASYNCNET

endmodule
