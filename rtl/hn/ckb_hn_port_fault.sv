// Merges the fault events of one agent port into one report per cycle, sources in rotation.
module ckb_hn_port_fault
  import ckb_hn_pkg::*;
  import ckb_hn_port_pkg::*;
#(
    parameter int unsigned Agent = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          [NumPortFaults-1:0] event_i,
    output ckb_hn_fault_t                     fault_o
);

  localparam int unsigned SrcW = $clog2(NumPortFaults);

  // A source that waits keeps one report, and its repeats merge into it. A merge marks the
  // report of the same cycle as lost. The merged event has its source's code, so no status bit
  // is lost with it.
  logic [NumPortFaults-1:0] pend_q, pend_d;
  logic [NumPortFaults-1:0] cand;
  logic [NumPortFaults-1:0] gnt;
  logic [SrcW-1:0] gnt_idx;
  logic gnt_valid;
  ckb_hn_fault_t fault_q, fault_d;

  assign cand = pend_q | event_i;

  ckb_rr_arb #(
      .N(NumPortFaults)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cand),
      .advance_i  (gnt_valid),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  always_comb begin
    pend_d        = cand & ~gnt;
    fault_d       = '0;
    fault_d.valid = gnt_valid;
    fault_d.code  = gnt_valid ? port_fault_code(ckb_hn_port_fsrc_e'(gnt_idx)) : HFC_NONE;
    fault_d.index = 8'(Agent);
    fault_d.lost  = (event_i & pend_q) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      fault_q <= '0;
    end else begin
      pend_q  <= pend_d;
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_fault_known, fault_q.valid)
  `CKB_ASSERT(a_code_with_valid, fault_q.valid == (fault_q.code != HFC_NONE))
  `CKB_ASSERT(a_lost_with_report, fault_q.lost |-> fault_q.valid)
  `CKB_COVER(c_two_at_once, $countones(event_i) > 1)
  `CKB_COVER(c_merged, fault_q.lost)

endmodule
