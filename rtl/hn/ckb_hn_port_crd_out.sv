// Outbound credit pool that counts the agent's credit pulses up to 64.
module ckb_hn_port_crd_out
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic crd_i,      // pin, one credit returned
    input  logic up_i,       // pulses count only while the link is up
    input  logic take_i,     // one transfer sent
    output logic avail_o,
    output logic overflow_o  // pulse past the pool size
);

  logic crd_q;
  logic [CrdW-1:0] count_q, count_d;
  logic overflow_q, overflow_d;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= 1'b0;
    end else begin
      crd_q <= crd_i;
    end
  end

  // COUNT
  always_comb begin
    count_d    = count_q;
    overflow_d = 1'b0;
    if (!up_i) begin
      count_d = '0;
    end else if (crd_q && !take_i) begin
      if (count_q == CrdW'(CrdMax)) begin
        overflow_d = 1'b1;
      end else begin
        count_d = count_q + 1'b1;
      end
    end else if (take_i && !crd_q) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      count_q    <= count_d;
      overflow_q <= overflow_d;
    end
  end

  assign avail_o    = (count_q != '0);
  assign overflow_o = overflow_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_take_with_credit, take_i |-> avail_o && up_i)
  `CKB_ASSERT(a_count_range, count_q <= CrdW'(CrdMax))
  `CKB_COVER(c_pool_full, count_q == CrdW'(CrdMax))

endmodule
