// Inbound credit pool: every entry granted after link-up, then one pulse per entry freed.
module ckb_hn_port_crd_in #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned FreeW = 2,                 // width of the per-cycle free count
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             up_i,
    input  logic             live_i,
    input  logic             arrive_i,  // transfer of this pool in the pin register
    output logic             drop_o,    // arrival that holds no credit
    input  logic [FreeW-1:0] free_i,    // entries freed this cycle
    output logic             crd_o
);

  logic [CntW-1:0] owed_q, owed_d;  // entries not yet granted
  logic [CntW-1:0] held_q, held_d;  // granted and not yet used by the agent
  logic crd_q;
  logic grant;
  logic used;

  assign grant  = live_i && (owed_q != '0);
  assign drop_o = arrive_i && (held_q == '0);
  assign used   = arrive_i && (held_q != '0);

  // While the link is down every entry is owed again and the buffer behind it is emptied, so
  // frees that land then are not counted.
  always_comb begin
    owed_d = owed_q + CntW'(free_i) - CntW'(grant);
    held_d = held_q + CntW'(crd_q) - CntW'(used);
    if (!up_i) begin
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
  `CKB_ASSERT(a_grant_live, crd_q |-> $past(live_i))
  `CKB_COVER(c_all_granted, up_i && (owed_q == '0))

endmodule
