// Merges fault events of one fault port, one per cycle, lowest input first.
module ckb_fab_fault_mux
  import ckb_pkg::*;
#(
    parameter int unsigned N = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  ckb_fault_t [N-1:0] event_i,
    output ckb_fault_t         fault_o
);

  ckb_fault_t [N-1:0] pend_q, pend_d;
  ckb_fault_t [N-1:0] cand;
  ckb_fault_t fault_q, fault_d;
  logic [N-1:0] pick;

  // A waiting event keeps its code and index, and a repeat of it merges into it.
  always_comb begin
    fault_d = '0;
    pend_d  = pend_q;
    for (int unsigned i = 0; i < N; i++) begin
      cand[i] = pend_q[i].valid ? pend_q[i] : event_i[i];
    end
    pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (cand[i].valid) begin
        pick = '0;
        pick[i] = 1'b1;
        fault_d = cand[i];
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      pend_d[i] = pick[i] ? '0 : cand[i];
    end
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
  `CKB_ASSERT(a_pick_onehot, $onehot0(pick))

endmodule
