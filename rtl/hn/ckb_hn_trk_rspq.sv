// Answer queue of one agent: a grant and a write-ack may enter in one cycle, emptied while down.
module ckb_hn_trk_rspq
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic        grant_valid_i,
    input ckb_hn_rsp_t grant_i,
    input logic        ack_valid_i,
    input ckb_hn_rsp_t ack_i,
    output logic       room_o,         // two more answers fit

    output logic        rsp_valid_o,
    output ckb_hn_rsp_t rsp_o,
    input  logic        rsp_ready_i
);

  localparam int unsigned PtrW = $clog2(RspQDepth);
  localparam int unsigned CntW = $clog2(RspQDepth + 1);

  ckb_hn_rsp_t mem_q[RspQDepth];
  logic [PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [CntW-1:0] count_q, count_d;
  logic room_q;
  logic pop;
  logic [1:0] pushes;

  assign rsp_valid_o = (count_q != '0);
  assign rsp_o = mem_q[rd_ptr_q];
  assign room_o = room_q;
  assign pop = rsp_valid_o && rsp_ready_i;
  assign pushes = 2'(grant_valid_i) + 2'(ack_valid_i);

  // POINTERS
  always_comb begin
    rd_ptr_d = rd_ptr_q + PtrW'(pop);
    wr_ptr_d = wr_ptr_q + PtrW'(pushes);
    count_d  = count_q + CntW'(pushes) - CntW'(pop);
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      room_q   <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
      room_q   <= !flush_i && (count_d <= CntW'(RspQDepth - 2));
    end
  end

  // STORAGE
  // The grant goes first when both enter in one cycle.
  always_ff @(posedge clk_i) begin
    if (grant_valid_i) begin
      mem_q[wr_ptr_q] <= grant_i;
    end
    if (ack_valid_i) begin
      mem_q[wr_ptr_q+PtrW'(grant_valid_i)] <= ack_i;
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_push_with_room, (grant_valid_i || ack_valid_i) |-> room_q || flush_i)
  `CKB_ASSERT(a_count_range, count_q <= CntW'(RspQDepth))
  `CKB_ASSERT(a_rsp_hold, (rsp_valid_o && !rsp_ready_i && !flush_i) |=> rsp_valid_o)
  `CKB_ASSERT(a_rsp_stable, (rsp_valid_o && !rsp_ready_i && !flush_i) |=> $stable(rsp_o))
  `CKB_COVER(c_two_pushes, grant_valid_i && ack_valid_i)
  // verilator lint_on SYNCASYNCNET

endmodule
