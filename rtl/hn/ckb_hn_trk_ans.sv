// Answers of the request trackers: grant pick, and memory reads checked against the write entries.
module ckb_hn_trk_ans
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // fields of the request trackers
    input logic [NumReqTrk-1:0][   AgentW-1:0] agent_i,
    input logic [NumReqTrk-1:0][     TxnW-1:0] txn_i,
    input logic [NumReqTrk-1:0][LineAddrW-1:0] laddr_i,
    input logic [NumReqTrk-1:0][AddrBytes-1:0] apar_i,
    input logic [NumReqTrk-1:0]                err_i,     // answered with error status
    input logic [NumReqTrk-1:0]                down_i,    // its agent's link is down

    // grants: a decision of this cycle goes first, then the trackers that wait to grant
    input  logic                 bypass_i,
    input  logic [  ReqTrkW-1:0] bypass_trk_i,
    input  logic                 bypass_err_i,
    input  logic [NumReqTrk-1:0] grant_req_i,
    output logic [NumReqTrk-1:0] granted_o,
    output logic                 grant_valid_o,
    output logic [   AgentW-1:0] grant_agent_o,
    output ckb_hn_rsp_t          grant_o,

    // memory reads
    input  logic [NumReqTrk-1:0] mem_req_i,
    output logic [NumReqTrk-1:0] mem_taken_o,  // moved to the check stage
    output logic                 chk_valid_o,
    output logic [  ReqTrkW-1:0] chk_trk_o,
    output logic                 chk_down_o,   // dropped, the agent is down
    output logic                 chk_block_o,  // a write of the line is still open
    output logic                 chk_issue_o,  // read moved to the mrd register
    output logic [LineAddrW-1:0] chk_laddr_o,
    input  logic                 chk_block_i,

    output logic           mrd_valid_o,
    output ckb_hn_mem_rd_t mrd_o,
    input  logic           mrd_ready_i
);

  // GRANTS
  logic [NumReqTrk-1:0] grant_onehot;
  logic [ReqTrkW-1:0] grant_idx;
  logic grant_any;
  logic grant_take;

  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_grant_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (grant_req_i),
      .advance_i  (grant_take),
      .gnt_o      (grant_onehot),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_any)
  );

  assign grant_take = grant_any && !bypass_i;
  assign granted_o = bypass_i ? '0 : grant_onehot;

  // The picked tracker's fields are selected by the one-hot pick, each bit by one reduction so
  // that synthesis builds a balanced tree, and a bypass's fields by its tracker number from the
  // filter result. The bypass itself comes late, so it only selects between the two at the end.
  localparam int unsigned FieldW = AgentW + 1 + TxnW + LineAddrW;

  logic [NumReqTrk-1:0][FieldW-1:0] trk_fields;  // agent, error, transaction and line
  logic [FieldW-1:0][NumReqTrk-1:0] grant_bits;
  logic [FieldW-1:0] grant_fields;
  logic [AgentW-1:0] pick_agent;
  ckb_hn_rsp_t pick_grant;
  ckb_hn_rsp_t bypass_grant;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_fields
    assign trk_fields[t] = {agent_i[t], err_i[t], txn_i[t], laddr_i[t]};
  end

  always_comb begin
    for (int unsigned b = 0; b < FieldW; b++) begin
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        grant_bits[b][t] = grant_onehot[t] && trk_fields[t][b];
      end
      grant_fields[b] = |grant_bits[b];
    end
    pick_grant = '0;
    pick_grant.op = OP_GRANT;
    {pick_agent, pick_grant.err, pick_grant.txn, pick_grant.laddr} = grant_fields;
  end

  always_comb begin
    bypass_grant = '0;
    bypass_grant.op = OP_GRANT;
    bypass_grant.err = bypass_err_i || err_i[bypass_trk_i];
    bypass_grant.txn = txn_i[bypass_trk_i];
    bypass_grant.laddr = laddr_i[bypass_trk_i];
  end

  assign grant_valid_o = bypass_i || grant_any;
  assign grant_agent_o = bypass_i ? agent_i[bypass_trk_i] : pick_agent;
  assign grant_o = bypass_i ? bypass_grant : pick_grant;

  // MEMORY READS
  // A pick stage, a check of the line against the write entries, then the mrd register. The
  // check stage copies the line, the error and a one-hot of its tracker when it takes the read,
  // so that the check against the write entries starts from flops. These fields of a tracker do
  // not change while its read waits in the stage.
  logic [NumReqTrk-1:0] mem_onehot;
  logic [ReqTrkW-1:0] mem_idx;
  logic mem_any;
  logic mem_take;
  logic chk_valid_q;
  logic [ReqTrkW-1:0] chk_trk_q;
  logic [NumReqTrk-1:0] chk_pick_q;
  logic [LineAddrW-1:0] chk_laddr_q;
  logic chk_err_q;
  logic [LineAddrW-1:0][NumReqTrk-1:0] mem_bits;
  logic [LineAddrW-1:0] pick_laddr;
  logic pick_err;
  logic chk_leave;
  logic mrd_valid_q;
  ckb_hn_mem_rd_t mrd_q;

  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_mem_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (mem_req_i),
      .advance_i  (mem_take),
      .gnt_o      (mem_onehot),
      .gnt_idx_o  (mem_idx),
      .gnt_valid_o(mem_any)
  );

  always_comb begin
    for (int unsigned b = 0; b < LineAddrW; b++) begin
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        mem_bits[b][t] = mem_onehot[t] && laddr_i[t][b];
      end
      pick_laddr[b] = |mem_bits[b];
    end
  end

  assign pick_err = |(mem_onehot & err_i);
  assign chk_laddr_o = chk_laddr_q;
  assign chk_down_o = chk_valid_q && ((chk_pick_q & down_i) != '0);
  assign chk_block_o = chk_valid_q && !chk_down_o && chk_block_i && !chk_err_q;
  assign chk_issue_o = chk_valid_q && !chk_down_o && !chk_block_o &&
      (!mrd_valid_q || mrd_ready_i);
  assign chk_leave = chk_down_o || chk_block_o || chk_issue_o;
  assign mem_take = mem_any && (!chk_valid_q || chk_leave);
  assign mem_taken_o = mem_take ? mem_onehot : '0;
  assign chk_valid_o = chk_valid_q;
  assign chk_trk_o = chk_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      chk_trk_q <= '0;
      mrd_valid_q <= 1'b0;
    end else begin
      if (mem_take) begin
        chk_valid_q <= 1'b1;
        chk_trk_q <= mem_idx;
      end else if (chk_leave) begin
        chk_valid_q <= 1'b0;
      end
      if (chk_issue_o) begin
        mrd_valid_q <= 1'b1;
      end else if (mrd_ready_i) begin
        mrd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_take) begin
      chk_pick_q <= mem_onehot;
      chk_laddr_q <= pick_laddr;
      chk_err_q <= pick_err;
    end
    if (chk_issue_o) begin
      mrd_q.trk <= chk_trk_q;
      mrd_q.agent <= agent_i[chk_trk_q];
      mrd_q.txn <= txn_i[chk_trk_q];
      mrd_q.laddr <= chk_laddr_q;
      mrd_q.apar <= apar_i[chk_trk_q];
      mrd_q.err <= chk_err_q;
    end
  end

  assign mrd_valid_o = mrd_valid_q;
  assign mrd_o = mrd_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_HANDSHAKE(a_mrd, mrd_valid_o, mrd_ready_i, mrd_o)
  `CKB_ASSERT(a_bypass_alone, bypass_i |-> !grant_req_i[bypass_trk_i])
  `CKB_ASSERT(a_grant_onehot, $onehot0(grant_onehot) && (!grant_any || grant_onehot[grant_idx]))
  `CKB_ASSERT(a_check_not_picked, chk_valid_q |-> !mem_req_i[chk_trk_q])
  `CKB_ASSERT(a_check_copy, chk_valid_q |-> (chk_pick_q == (NumReqTrk'(1) << chk_trk_q)) &&
      (chk_laddr_q == laddr_i[chk_trk_q]) && (chk_err_q == err_i[chk_trk_q]))
  `CKB_COVER(c_read_blocked, chk_block_o)
  `CKB_COVER(c_bypass_and_pick, bypass_i && grant_any)
  // verilator lint_on SYNCASYNCNET

endmodule
