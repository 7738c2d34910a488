// First-one picker with an optional rotating start, built as a prefix tree.
module ckb_wr_pick #(
    parameter int unsigned N = 48,
    parameter bit Rotate = 1'b1,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,  // the pick is taken this cycle
    output logic [   N-1:0] onehot_o,
    output logic [IdxW-1:0] idx_o,
    output logic            valid_o
);

  function automatic logic [N-1:0] first_one(input logic [N-1:0] value);
    logic [N-1:0] below;
    below = value << 1;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      below = below | (below << span);
    end
    return value & ~below;
  endfunction

  function automatic logic [IdxW-1:0] encode(input logic [N-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      index = index | ({IdxW{onehot[i]}} & IdxW'(i));
    end
    return index;
  endfunction

  logic [N-1:0] upper_q;  // requesters after the last winner
  logic [N-1:0] upper_req;

  assign upper_req = Rotate ? (req_i & upper_q) : '0;
  assign onehot_o = (upper_req != '0) ? first_one(upper_req) : first_one(req_i);
  assign idx_o = encode(onehot_o);
  assign valid_o = (req_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '1;
    end else if (Rotate && advance_i && valid_o) begin
      for (int unsigned i = 0; i < N; i++) begin
        upper_q[i] <= (IdxW'(i) > idx_o);
      end
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_pick_onehot, $onehot0(onehot_o))
  `CKB_ASSERT(a_pick_in_req, (onehot_o & ~req_i) == '0)
  `CKB_ASSERT(a_pick_valid, valid_o == (onehot_o != '0))

  // verilator lint_on SYNCASYNCNET

endmodule
