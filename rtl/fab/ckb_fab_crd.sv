// Outbound credit pool that counts the fabric's credit pulses up to 64.
module ckb_fab_crd
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic            en_i,       // link up, credits count
    input  logic            crd_i,      // one credit returned
    input  logic            take_i,     // one flit sent
    output logic [CrdW-1:0] count_o,
    output logic            avail_o,
    output logic            overflow_o  // credit past the pool size
);

  logic [CrdW-1:0] count_q, count_d;
  logic crd_q;
  logic overflow_q, overflow_d;

  // Credit pulses are registered at the pins before they count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= 1'b0;
    end else begin
      crd_q <= crd_i;
    end
  end

  always_comb begin
    count_d    = count_q;
    overflow_d = 1'b0;
    if (!en_i) begin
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

  assign count_o    = count_q;
  assign avail_o    = (count_q != '0);
  assign overflow_o = overflow_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_take_with_credit, take_i |-> (count_q != '0) && en_i)
  `CKB_ASSERT(a_count_range, count_q <= CrdW'(CrdMax))

endmodule
