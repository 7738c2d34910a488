// Two-level round-robin pick over many requesters: a pick inside each group of eight and a pick
// among the groups run side by side.
module ckb_rd_pick #(
    parameter int unsigned N = 48,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,   // grant taken this cycle
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  `include "ckb_assert.svh"

  localparam int unsigned GroupW = 8;
  localparam int unsigned NumGroups = (N + GroupW - 1) / GroupW;
  localparam int unsigned PadW = NumGroups * GroupW;

  // Bit i is set when any bit below i is set
  function automatic logic [GroupW-1:0] below_any(input logic [GroupW-1:0] value);
    logic [GroupW-1:0] acc;
    acc = value << 1;
    for (int unsigned step = 1; step < GroupW; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  // One round-robin step: the lowest request above the mask, else the lowest request. The
  // winner's prefix is also the next mask.
  function automatic logic [2*GroupW-1:0] rr_step(input logic [GroupW-1:0] req,
                                                  input logic [GroupW-1:0] mask);
    logic [GroupW-1:0] masked;
    logic [GroupW-1:0] masked_below;
    logic [GroupW-1:0] plain_below;
    masked = req & mask;
    masked_below = below_any(masked);
    plain_below = below_any(req);
    if (masked != '0) begin
      return {masked_below, masked & ~masked_below};
    end
    return {plain_below, req & ~plain_below};
  endfunction

  logic [PadW-1:0] req_pad;
  logic [GroupW-1:0] inner_mask_q[NumGroups];  // requesters above the group's last winner
  logic [GroupW-1:0] inner_gnt[NumGroups];
  logic [GroupW-1:0] inner_next[NumGroups];
  logic [GroupW-1:0] group_req;
  logic [GroupW-1:0] group_mask_q;  // groups above the last winning group
  logic [GroupW-1:0] group_gnt;
  logic [GroupW-1:0] group_next;
  logic [PadW-1:0] gnt_pad;

  assign req_pad = PadW'(req_i);

  // INNER PICKS
  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    assign {inner_next[g], inner_gnt[g]} = rr_step(req_pad[g*GroupW+:GroupW], inner_mask_q[g]);
    assign group_req[g] = (req_pad[g*GroupW+:GroupW] != '0);
  end

  for (genvar g = NumGroups; g < GroupW; g++) begin : g_spare
    assign group_req[g] = 1'b0;
  end

  // GROUP PICK
  assign {group_next, group_gnt} = rr_step(group_req, group_mask_q);

  for (genvar g = 0; g < NumGroups; g++) begin : g_gnt
    assign gnt_pad[g*GroupW+:GroupW] = group_gnt[g] ? inner_gnt[g] : '0;
  end

  assign gnt_o = gnt_pad[N-1:0];
  assign gnt_valid_o = (group_req != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o = gnt_idx_o | (gnt_o[i] ? IdxW'(i) : '0);
    end
  end

  // MASKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_mask_q <= '1;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        inner_mask_q[g] <= '1;
      end
    end else if (advance_i && gnt_valid_o) begin
      group_mask_q <= group_next;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (group_gnt[g]) begin
          inner_mask_q[g] <= inner_next[g];
        end
      end
    end
  end

  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_onehot, $onehot0(gnt_o))
  `CKB_ASSERT(a_gnt_in_req, (gnt_o & ~req_i) == '0)
  `CKB_ASSERT(a_gnt_when_req, gnt_valid_o |-> (gnt_o != '0))
  // verilator lint_on SYNCASYNCNET

endmodule
