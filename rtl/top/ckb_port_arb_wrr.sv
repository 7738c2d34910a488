// Weighted round-robin pick among the ports, one grant per cycle.
module ckb_port_arb_wrr #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic [     3:0] weight_i   [N],
    input  logic            advance_i,       // grant taken this cycle
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  // TURN STATE
  logic [IdxW-1:0] cur_q;
  logic [3:0] left_q;  // grants the current port may still take in its turn
  logic stay;
  logic [IdxW-1:0] next_idx;
  logic next_valid;

  assign stay = req_i[cur_q] && (left_q != '0);

  // NEXT PORT AFTER THE CURRENT ONE
  // The search ends at the current port itself, so a lone requester starts a fresh turn.
  always_comb begin
    next_idx   = cur_q;
    next_valid = 1'b0;
    for (int unsigned k = 1; k <= N; k++) begin
      logic [IdxW:0] candidate;
      candidate = (IdxW + 1)'(cur_q) + (IdxW + 1)'(k);
      if (candidate >= (IdxW + 1)'(N)) begin
        candidate = candidate - (IdxW + 1)'(N);
      end
      if (!next_valid && req_i[candidate[IdxW-1:0]]) begin
        next_idx   = candidate[IdxW-1:0];
        next_valid = 1'b1;
      end
    end
  end

  assign gnt_idx_o   = stay ? cur_q : next_idx;
  assign gnt_valid_o = stay || next_valid;

  always_comb begin
    gnt_o = '0;
    if (gnt_valid_o) begin
      gnt_o[gnt_idx_o] = 1'b1;
    end
  end

  // A weight of zero serves the port as a weight of one, so no port can be shut out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= '0;
      left_q <= '0;
    end else if (advance_i && gnt_valid_o) begin
      if (stay) begin
        left_q <= left_q - 1'b1;
      end else begin
        cur_q  <= next_idx;
        left_q <= (weight_i[next_idx] == '0) ? '0 : weight_i[next_idx] - 1'b1;
      end
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_onehot, $onehot0(gnt_o))
  `CKB_ASSERT(a_gnt_in_req, (gnt_o & ~req_i) == '0)
  `CKB_ASSERT(a_work_conserving, (req_i != '0) |-> gnt_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
