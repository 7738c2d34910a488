// Snoop pipeline: register, compare against every tracker, decide and respond.
module ckb_wr_snoop
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter int unsigned NumTrk = NumWrTrk
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      snp_valid_i,
    output logic      snp_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_flit_t snp_flit_i,    // only txn and address matter
    // verilator lint_on UNUSEDSIGNAL
    output logic      srsp_valid_o,
    input  logic      srsp_ready_i,
    output ckb_flit_t srsp_flit_o,

    // TRACKER TABLE
    input ckb_trk_info_t info_i[NumTrk],
    input logic [NumTrk-1:0] busy_i,
    input logic [NumTrk-1:0] alloc_onehot_i,  // trackers taking a new line this cycle
    output logic [NumTrk-1:0] hit_o,  // decision applied this cycle
    input logic [NumTrk-1:0] giveup_i,

    input logic link_lost_i
);

  logic advance;

  // STAGE 1: COMPARE
  // The fabric port registers the SNP flit, so the compare works on it directly and the
  // response leaves two cycles after the flit is taken.
  logic s2_valid_q;
  logic [TxnW-1:0] s2_txn_q;
  logic [LineAddrW-1:0] s2_laddr_q;
  logic [NumTrk-1:0] s2_hit_q;
  logic [NumTrk-1:0] compare;
  logic [LineAddrW-1:0] snp_laddr;

  // STAGE 2: DECIDE AND RESPOND
  logic srsp_valid_q;
  ckb_flit_t srsp_flit_q;

  assign advance = !srsp_valid_q || srsp_ready_i;
  assign snp_ready_o = advance && !link_lost_i;
  assign snp_laddr = snp_flit_i.addr[AddrW-1:LineOffW];

  for (genvar t = 0; t < NumTrk; t++) begin : g_cmp
    assign compare[t] = busy_i[t] && (info_i[t].laddr == snp_laddr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_txn_q   <= '0;
      s2_laddr_q <= '0;
      s2_hit_q   <= '0;
    end else if (link_lost_i) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= snp_valid_i;
      s2_txn_q   <= snp_flit_i.txn;
      s2_laddr_q <= snp_laddr;
      s2_hit_q   <= compare & ~alloc_onehot_i;
    end else begin
      // a tracker that takes a new line while the snoop waits is not the one it looked for
      s2_hit_q <= s2_hit_q & ~alloc_onehot_i;
    end
  end

  // DECIDE AND RESPOND
  logic returned;

  assign hit_o = (s2_valid_q && advance) ? s2_hit_q : '0;
  assign returned = |(giveup_i & hit_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_valid_q <= 1'b0;
      srsp_flit_q  <= '0;
    end else if (link_lost_i) begin
      srsp_valid_q <= 1'b0;
    end else if (advance) begin
      srsp_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        srsp_flit_q <= '0;
        srsp_flit_q.op <= OP_SNP_RSP;
        srsp_flit_q.txn <= s2_txn_q;
        srsp_flit_q.addr <= {s2_laddr_q, {LineOffW{1'b0}}};
        srsp_flit_q.pending <= !returned;
      end
    end
  end

  assign srsp_valid_o = srsp_valid_q;
  assign srsp_flit_o  = srsp_flit_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_srsp_hold, (srsp_valid_o && !srsp_ready_i && !link_lost_i) |=> srsp_valid_o)
  `CKB_ASSERT(a_srsp_stable, (srsp_valid_o && !srsp_ready_i && !link_lost_i) |=> $stable
                             (srsp_flit_o))
  `CKB_ASSERT(a_snp_op, (snp_valid_i && snp_ready_o) |-> (snp_flit_i.op == OP_SNP_INV))
  // two cycles from SNP to SRSP while the response channel moves
  `CKB_ASSERT(
      a_snp_latency,
      (snp_valid_i && snp_ready_o) ##1 (srsp_ready_i && !link_lost_i) |=> (srsp_valid_o || $past
      (link_lost_i)))

  // verilator lint_on SYNCASYNCNET

endmodule
