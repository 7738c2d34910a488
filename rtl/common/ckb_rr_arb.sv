// Round-robin arbiter with a one-hot grant and a registered pointer.
module ckb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,  // grant taken this cycle
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  logic [N-1:0] mask_q;  // requesters above the last winner
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt, plain_gnt;

  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req_i & (~req_i + 1'b1);
  assign gnt_o      = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      // requesters strictly above the winner
      mask_q <= ~((gnt_o << 1) - 1'b1) & ~gnt_o;
    end
  end

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_onehot, $onehot0(gnt_o))
  `CKB_ASSERT(a_gnt_in_req, (gnt_o & ~req_i) == '0)

endmodule
