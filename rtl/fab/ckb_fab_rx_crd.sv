// Inbound credit grant: the buffer's entries after link-up, then one per entry freed.
module ckb_fab_rx_crd #(
    parameter  int unsigned Depth = 8,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       link_ok_i,
    input  logic       arrive_i,   // flit at the pin register
    output logic       drop_o,     // arrival that holds no credit
    input  logic [1:0] free_i,     // entries freed this cycle
    output logic       crd_o
);

  logic [CntW-1:0] owed_q, owed_d;  // entries not yet granted
  logic [CntW-1:0] held_q, held_d;  // granted and not yet used by the fabric
  logic crd_q;
  logic grant;
  logic used;

  assign grant  = link_ok_i && (owed_q != '0);
  assign drop_o = arrive_i && (held_q == '0);
  assign used   = arrive_i && (held_q != '0);

  // While the link is down every entry is owed again, and the buffer behind is emptied.
  always_comb begin
    owed_d = owed_q + CntW'(free_i) - CntW'(grant);
    held_d = held_q + CntW'(crd_q) - CntW'(used);
    if (!link_ok_i) begin
      owed_d = CntW'(Depth);
      held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= CntW'(Depth);
      held_q <= '0;
      crd_q  <= 1'b0;
    end else begin
      owed_q <= owed_d;
      held_q <= held_d;
      crd_q  <= grant;
    end
  end

  assign crd_o = crd_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_owed_range, owed_q <= CntW'(Depth))
  `CKB_ASSERT(a_held_range, held_q <= CntW'(Depth))
  `CKB_ASSERT(a_budget, (CntW + 1)'(owed_q) + (CntW + 1)'(held_q) <= (CntW + 1)'(Depth))

endmodule
