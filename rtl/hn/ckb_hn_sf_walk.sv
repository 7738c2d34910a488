// Snoop filter walks: the reset walk and the link-down walk with its forced slots.
module ckb_hn_sf_walk
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumAgents-1:0] down_i,
    input logic                 issue_i,     // the walk slot is taken at S0 this cycle
    input logic [NumAgents-1:0] fin_done_i,  // a finishing walk operation left S4
    input logic                 init_end_i,  // the last reset-walk write left S4

    output logic                 want_o,       // a walk operation is waiting
    output logic                 force_o,      // the slot must go to the walk
    output logic                 reserve_o,    // keep requests off the walk's set
    output logic                 init_o,       // the operation is a reset-walk write
    output logic [     SetW-1:0] set_o,
    output logic [NumAgents-1:0] fin_o,        // agents whose walk ends with this operation
    output logic [NumAgents-1:0] in_walk_o,
    output logic [NumAgents-1:0] walk_done_o,
    output logic                 init_done_o
);

  localparam int unsigned BudgetW = 6;
  localparam int unsigned ReserveAt = 4;  // cycles an operation takes from S0 to leaving S4
  localparam logic signed [BudgetW-1:0] BudgetFull = BudgetW'(WalkMinGap - 1);
  localparam logic signed [BudgetW-1:0] BudgetReserve = BudgetW'(ReserveAt);
  localparam logic signed [BudgetW-1:0] BudgetMin = -BudgetW'(WalkMinGap * 2);

  logic init_q, init_d;
  logic init_done_q, init_done_d;
  logic [SetW-1:0] ptr_q, ptr_d;
  logic [NumAgents-1:0] down_q;
  logic [NumAgents-1:0] joined_q, joined_d;
  logic [NumAgents-1:0] fin_pend_q, fin_pend_d;
  logic [NumAgents-1:0][SetW-1:0] start_q, start_d;
  logic signed [BudgetW-1:0] budget_q, budget_d;
  logic [NumAgents-1:0] rise;
  logic [SetW-1:0] ptr_next;
  logic active;

  // Rises are taken once the reset walk is over, which has cleared every agent anyway
  assign rise = down_i & ~down_q & {NumAgents{init_done_q}};
  assign ptr_next = ptr_q + 1'b1;
  assign active = (joined_q != '0);

  assign want_o = init_q || active;
  assign force_o = active && (budget_q <= 0);
  assign reserve_o = active && (budget_q <= BudgetReserve);
  assign init_o = init_q;
  assign set_o = ptr_q;
  assign in_walk_o = joined_q;
  assign init_done_o = init_done_q;

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    assign fin_o[a] = joined_q[a] && !fin_pend_q[a] && (start_q[a] == ptr_next);
    assign walk_done_o[a] = init_done_q && !joined_q[a] && !rise[a];
  end

  // POINTER AND AGENTS
  always_comb begin
    init_d = init_q;
    init_done_d = init_done_q || init_end_i;
    ptr_d = ptr_q;
    joined_d = joined_q;
    fin_pend_d = fin_pend_q;
    start_d = start_q;

    if (issue_i) begin
      ptr_d = ptr_next;
      if (init_q && (ptr_q == SetW'(NumSets - 1))) begin
        init_d = 1'b0;
      end
      if (!init_q) begin
        fin_pend_d = fin_pend_q | fin_o;
      end
    end

    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (fin_done_i[a] && fin_pend_q[a]) begin
        joined_d[a]   = 1'b0;
        fin_pend_d[a] = 1'b0;
      end
      // A rise restarts the agent, and a finishing operation already in flight no longer counts.
      // The slot taken in the rise cycle already clears the agent, because S2 masks it by down_i.
      if (rise[a]) begin
        joined_d[a]   = 1'b1;
        fin_pend_d[a] = 1'b0;
        start_d[a]    = ptr_q;
      end
    end
  end

  // FORCED SLOTS
  // A late walk slot shortens the next gap, so the walk keeps one slot in WalkMinGap cycles on
  // average however long a stall held it.
  always_comb begin
    budget_d = budget_q;
    if (!active) begin
      budget_d = BudgetFull;
    end else if (issue_i) begin
      budget_d = (budget_q < 0) ? (budget_q + BudgetFull) : BudgetFull;
    end else if (budget_q > BudgetMin) begin
      budget_d = budget_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_done_q <= 1'b0;
      ptr_q       <= '0;
      down_q      <= '1;
      joined_q    <= '0;
      fin_pend_q  <= '0;
      start_q     <= '0;
      budget_q    <= BudgetFull;
    end else begin
      init_q      <= init_d;
      init_done_q <= init_done_d;
      ptr_q       <= ptr_d;
      down_q      <= down_i;
      joined_q    <= joined_d;
      fin_pend_q  <= fin_pend_d;
      start_q     <= start_d;
      budget_q    <= budget_d;
    end
  end

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_sets_power_of_two, NumSets == (1 << SetW))
  `CKB_ASSERT(a_budget_bounded, active |-> (budget_q > BudgetMin))
  `CKB_ASSERT(a_fin_pend_joined, (fin_pend_q & ~joined_q) == '0)
  `CKB_ASSERT(a_init_done_stays, init_done_q |=> init_done_q)
  `CKB_ASSERT(a_no_init_after_done, init_done_q |-> !init_q)
  `CKB_ASSERT(a_forced_taken_soon, force_o |-> ##[0:WalkMinGap] issue_i)
  `CKB_COVER(c_forced_slot, force_o && issue_i)
  `CKB_COVER(c_late_slot, active && issue_i && (budget_q < 0))
  `CKB_COVER(c_two_walks, $countones(joined_q) > 1)
  `CKB_COVER(c_rejoin, |(rise & joined_q))

endmodule
