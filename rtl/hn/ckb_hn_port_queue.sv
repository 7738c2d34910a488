// Flop queue whose head sits in a register of its own, room guaranteed by the credits.
module ckb_hn_port_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16  // head register included
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic             push_i,
    input logic [Width-1:0] push_data_i,

    output logic             head_valid_o,
    output logic [Width-1:0] head_o,
    input  logic             pop_i
);

  localparam int unsigned BodyDepth = Depth - 1;
  localparam int unsigned CntW = $clog2(BodyDepth + 1);

  logic             head_valid_q;
  logic [Width-1:0] head_q;
  logic             head_free;
  logic             body_valid;
  logic             body_push;
  logic             body_pop;
  logic             bypass;
  logic [Width-1:0] body_q       [BodyDepth];
  logic [Width-1:0] body_head;
  logic [BodyDepth-1:0] rd_sel_q, rd_sel_d;  // one-hot, so no read passes the last entry
  logic [BodyDepth-1:0] wr_sel_q, wr_sel_d;
  logic [CntW-1:0] count_q, count_d;

  // HEAD REGISTER
  // A push goes straight to the head only while the body is empty, so order is kept.
  assign body_valid = (count_q != '0);
  assign head_free  = !head_valid_q || pop_i;
  assign body_pop   = head_free && body_valid;
  assign bypass     = head_free && !body_valid && push_i;
  assign body_push  = push_i && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= body_valid || push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (body_pop) begin
      head_q <= body_head;
    end else if (bypass) begin
      head_q <= push_data_i;
    end
  end

  // BODY POINTERS
  always_comb begin
    rd_sel_d = rd_sel_q;
    wr_sel_d = wr_sel_q;
    count_d  = count_q;
    if (body_push) begin
      wr_sel_d = {wr_sel_q[BodyDepth-2:0], wr_sel_q[BodyDepth-1]};
    end
    if (body_pop) begin
      rd_sel_d = {rd_sel_q[BodyDepth-2:0], rd_sel_q[BodyDepth-1]};
    end
    if (body_push && !body_pop) begin
      count_d = count_q + 1'b1;
    end else if (body_pop && !body_push) begin
      count_d = count_q - 1'b1;
    end
    if (flush_i) begin
      rd_sel_d = BodyDepth'(1);
      wr_sel_d = BodyDepth'(1);
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= BodyDepth'(1);
      wr_sel_q <= BodyDepth'(1);
      count_q  <= '0;
    end else begin
      rd_sel_q <= rd_sel_d;
      wr_sel_q <= wr_sel_d;
      count_q  <= count_d;
    end
  end

  // BODY STORAGE
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < BodyDepth; i++) begin
      if (body_push && wr_sel_q[i]) begin
        body_q[i] <= push_data_i;
      end
    end
  end

  always_comb begin
    body_head = '0;
    for (int unsigned i = 0; i < BodyDepth; i++) begin
      body_head |= body_q[i] & {Width{rd_sel_q[i]}};
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_room, body_push |-> (count_q != CntW'(BodyDepth)) || body_pop || flush_i)
  `CKB_ASSERT(a_pop_valid, pop_i |-> head_valid_q)
  `CKB_ASSERT(a_head_first, body_valid |-> head_valid_q)
  `CKB_ASSERT(a_pointers_onehot, $onehot(rd_sel_q) && $onehot(wr_sel_q))
  `CKB_COVER(c_full, count_q == CntW'(BodyDepth))
  `CKB_COVER(c_bypass, bypass)

endmodule
