// Filter operations of the trackers: SF_FINAL and SF_EVICT first, then SF_ACQ, then the admission.
module ckb_hn_trk_op
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // fields of the trackers
    input logic         [NumReqTrk-1:0][   AgentW-1:0] agent_i,
    input ckb_hn_kind_e [NumReqTrk-1:0]                kind_i,
    input logic         [   NumTrk-1:0][LineAddrW-1:0] laddr_i,
    input logic         [NumReqTrk-1:0][     WayW-1:0] way_i,
    input logic         [NumReqTrk-1:0]                down_i,   // its agent's link is down
    input logic         [   NumTrk-1:0][NumAgents-1:0] ret_i,

    input logic [NumReqTrk-1:0] final_req_i,
    input logic [NumReqTrk-1:0] acq_req_i,
    input logic [ NumEvTrk-1:0] evict_req_i,
    input logic [ NumEvTrk-1:0] handover_req_i,
    input logic [ NumEvTrk-1:0][ReqTrkW-1:0] ev_req_i,  // request tracker an eviction serves
    input logic [ NumEvTrk-1:0][   WayW-1:0] ev_way_i,

    // the admission of this cycle, when it needs no wait
    input logic               fast_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input ckb_hn_req_t        fast_i,  // kind, agent and line
    // verilator lint_on UNUSEDSIGNAL
    input logic [ReqTrkW-1:0] fast_trk_i,

    output logic           op_valid_o,
    output ckb_hn_sf_req_t op_o,
    input  logic           op_take_i,  // the slice takes the offer, if one is made

    output logic [   NumTrk-1:0] fin_taken_o,
    output logic [NumReqTrk-1:0] acq_taken_o,
    output logic                 fast_taken_o
);

  logic [NumTrk-1:0] fin_req;
  logic [NumTrk-1:0] fin_onehot;
  logic fin_any;
  logic [NumReqTrk-1:0] acq_onehot;
  logic acq_any;
  logic fin_take;
  logic acq_take;
  ckb_hn_sf_req_t [NumTrk-1:0] fin_op;
  ckb_hn_sf_req_t fin_pick;
  ckb_hn_sf_req_t [NumReqTrk-1:0] acq_op_all;
  ckb_hn_sf_req_t acq_op;
  ckb_hn_sf_req_t fast_op;
  logic [$bits(ckb_hn_sf_req_t)-1:0][NumTrk-1:0] fin_bits;
  logic [$bits(ckb_hn_sf_req_t)-1:0][NumReqTrk-1:0] acq_bits;

  // PAYLOADS
  // A tracker of a down agent sends its final state as read-once, which records nothing.
  for (genvar t = 0; t < NumReqTrk; t++) begin : g_req
    assign fin_req[t] = final_req_i[t];
    always_comb begin
      fin_op[t] = '0;
      fin_op[t].op = SF_FINAL;
      fin_op[t].kind = down_i[t] ? KIND_RD_ONCE : kind_i[t];
      fin_op[t].trk = HnTrkW'(t);
      fin_op[t].agent = agent_i[t];
      fin_op[t].laddr = laddr_i[t];
      fin_op[t].way = way_i[t];
      fin_op[t].way_valid = 1'b1;
      fin_op[t].returned = ckb_hn_agents_t'(ret_i[t]);
    end
  end

  // The hand-over is sent on the requester's behalf.
  for (genvar e = 0; e < NumEvTrk; e++) begin : g_ev
    logic [ReqTrkW-1:0] req;
    assign req = ev_req_i[e];
    assign fin_req[NumReqTrk+e] = evict_req_i[e] || handover_req_i[e];
    always_comb begin
      fin_op[NumReqTrk+e] = '0;
      fin_op[NumReqTrk+e].way = ev_way_i[e];
      fin_op[NumReqTrk+e].way_valid = 1'b1;
      if (evict_req_i[e]) begin
        fin_op[NumReqTrk+e].op = SF_EVICT;
        fin_op[NumReqTrk+e].kind = KIND_RD_ONCE;
        fin_op[NumReqTrk+e].trk = HnTrkW'(NumReqTrk + e);
        fin_op[NumReqTrk+e].laddr = laddr_i[NumReqTrk+e];
      end else begin
        fin_op[NumReqTrk+e].op = SF_FINAL;
        fin_op[NumReqTrk+e].kind = down_i[req] ? KIND_RD_ONCE : kind_i[req];
        fin_op[NumReqTrk+e].trk = HnTrkW'(req);
        fin_op[NumReqTrk+e].agent = agent_i[req];
        fin_op[NumReqTrk+e].laddr = laddr_i[req];
        fin_op[NumReqTrk+e].returned = ckb_hn_agents_t'(ret_i[NumReqTrk+e]);
      end
    end
  end

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_acq
    always_comb begin
      acq_op_all[t] = '0;
      acq_op_all[t].op = SF_ACQ;
      acq_op_all[t].kind = kind_i[t];
      acq_op_all[t].trk = HnTrkW'(t);
      acq_op_all[t].agent = agent_i[t];
      acq_op_all[t].laddr = laddr_i[t];
    end
  end

  // PICKS
  // The operations are selected by the arbiters' one-hot picks, which keeps an index encode and
  // a binary mux off the path from the trackers' states to the filter's slice. Each bit is one
  // reduction, so that synthesis builds a balanced tree and not a chain.
  // Index outputs unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_rr_arb #(
      .N(NumTrk)
  ) u_fin_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fin_req),
      .advance_i  (fin_take),
      .gnt_o      (fin_onehot),
      .gnt_idx_o  (),
      .gnt_valid_o(fin_any)
  );

  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_acq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (acq_req_i),
      .advance_i  (acq_take),
      .gnt_o      (acq_onehot),
      .gnt_idx_o  (),
      .gnt_valid_o(acq_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    for (int unsigned b = 0; b < $bits(ckb_hn_sf_req_t); b++) begin
      for (int unsigned k = 0; k < NumTrk; k++) begin
        fin_bits[b][k] = fin_onehot[k] && fin_op[k][b];
      end
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        acq_bits[b][t] = acq_onehot[t] && acq_op_all[t][b];
      end
      fin_pick[b] = |fin_bits[b];
      acq_op[b] = |acq_bits[b];
    end
    fast_op = '0;
    fast_op.op = SF_ACQ;
    fast_op.kind = fast_i.kind;
    fast_op.trk = HnTrkW'(fast_trk_i);
    fast_op.agent = fast_i.agent;
    fast_op.laddr = fast_i.laddr;
  end

  // OFFER
  assign op_valid_o = fin_any || acq_any || fast_valid_i;
  assign op_o = fin_any ? fin_pick : (acq_any ? acq_op : fast_op);
  assign fin_take = op_take_i && fin_any;
  assign acq_take = op_take_i && !fin_any && acq_any;
  assign fin_taken_o = fin_take ? fin_onehot : '0;
  assign acq_taken_o = acq_take ? acq_onehot : '0;
  assign fast_taken_o = op_take_i && !fin_any && !acq_any && fast_valid_i;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_one_kind, $onehot0(evict_req_i & handover_req_i))
  `CKB_ASSERT(a_take_one, (op_take_i && op_valid_o) |-> $onehot({fin_take, acq_take, fast_taken_o}))
  `CKB_ASSERT(a_take_none, !(op_take_i && op_valid_o) |-> !(fin_take || acq_take || fast_taken_o))
  `CKB_COVER(c_fast, fast_taken_o)
  `CKB_COVER(c_final_over_acq, fin_take && acq_any)
  // verilator lint_on SYNCASYNCNET

endmodule
