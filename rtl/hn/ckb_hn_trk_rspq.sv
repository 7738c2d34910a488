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

  // A slot holds the fields of a grant that vary, a whole write-ack and which of the two it is
  logic [RspQDepth-1:0] grant_err_q;
  logic [TxnW-1:0] grant_txn_q[RspQDepth];
  logic [LineAddrW-1:0] grant_laddr_q[RspQDepth];
  ckb_hn_rsp_t ack_q[RspQDepth];
  logic [RspQDepth-1:0] is_ack_q;
  logic [PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [CntW-1:0] count_q, count_d;
  logic room_q, room_d;
  logic pop;

  assign rsp_valid_o = (count_q != '0);
  assign room_o = room_q;
  assign pop = rsp_valid_o && rsp_ready_i;

  // POINTERS
  // The grant's valid comes last, so the next write pointer, count and room are formed for
  // both of its values and it only selects between them.
  logic [PtrW-1:0] wr_base;
  logic [CntW-1:0] count_base;
  logic room_base, room_grant;

  assign wr_base = wr_ptr_q + PtrW'(ack_valid_i);
  assign count_base = count_q + CntW'(ack_valid_i) - CntW'(pop);
  assign room_base = (count_base <= CntW'(RspQDepth - 2));
  assign room_grant = (count_base <= CntW'(RspQDepth - 3));

  always_comb begin
    rd_ptr_d = rd_ptr_q + PtrW'(pop);
    wr_ptr_d = grant_valid_i ? wr_base + PtrW'(1) : wr_base;
    count_d  = grant_valid_i ? count_base + CntW'(1) : count_base;
    room_d   = grant_valid_i ? room_grant : room_base;
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
      room_d   = 1'b0;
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
      room_q   <= room_d;
    end
  end

  // STORAGE
  // The free slot at the write pointer takes the grant, and it and the free slot after it take
  // the write-ack, whether either is valid or not. Only the source bit waits for the grant's
  // valid, which keeps the grant pick off the enables of the wide fields. The grant goes first
  // when both enter in one cycle.
  logic [PtrW-1:0] next_ptr;

  assign next_ptr = wr_ptr_q + PtrW'(1);

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RspQDepth; i++) begin
      if ((PtrW'(i) == wr_ptr_q) && (count_q < CntW'(RspQDepth))) begin
        grant_err_q[i] <= grant_i.err;
        grant_txn_q[i] <= grant_i.txn;
        grant_laddr_q[i] <= grant_i.laddr;
        ack_q[i] <= ack_i;
        is_ack_q[i] <= !grant_valid_i;
      end
      if ((PtrW'(i) == next_ptr) && (count_q < CntW'(RspQDepth - 1))) begin
        ack_q[i] <= ack_i;
        is_ack_q[i] <= 1'b1;
      end
    end
  end

  always_comb begin
    rsp_o = ack_q[rd_ptr_q];
    if (!is_ack_q[rd_ptr_q]) begin
      rsp_o = '0;
      rsp_o.op = OP_GRANT;
      rsp_o.err = grant_err_q[rd_ptr_q];
      rsp_o.txn = grant_txn_q[rd_ptr_q];
      rsp_o.laddr = grant_laddr_q[rd_ptr_q];
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_push_with_room, (grant_valid_i || ack_valid_i) |-> room_q || flush_i)
  `CKB_ASSERT(a_count_range, count_q <= CntW'(RspQDepth))
  `CKB_ASSERT(a_room_count, room_q |-> (count_q <= CntW'(RspQDepth - 2)))
  `CKB_ASSERT(a_rsp_hold, (rsp_valid_o && !rsp_ready_i && !flush_i) |=> rsp_valid_o)
  `CKB_ASSERT(a_rsp_stable, (rsp_valid_o && !rsp_ready_i && !flush_i) |=> $stable(rsp_o))
  `CKB_ASSERT(a_grant_form, grant_valid_i |-> (grant_i.op == OP_GRANT) && (grant_i.domain == '0) &&
      (grant_i.seq == '0))
  `CKB_ASSERT(a_ack_form, ack_valid_i |-> (ack_i.op != OP_GRANT))
  `CKB_COVER(c_two_pushes, grant_valid_i && ack_valid_i)
  // verilator lint_on SYNCASYNCNET

endmodule
