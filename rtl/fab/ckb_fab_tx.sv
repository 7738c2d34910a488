// Outbound pin register with bit-flip injection and an egress parity check on what is driven.
module ckb_fab_tx #(
    parameter  int unsigned Bytes = 32,
    localparam int unsigned DataW = 8 * Bytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             valid_i,
    input logic [DataW-1:0] data_i,
    input logic [Bytes-1:0] par_i,
    input logic             inj_en_i,  // flip one bit of this transfer
    input logic [      8:0] inj_bit_i, // data bits first, then parity bits

    output logic             valid_o,
    output logic [DataW-1:0] data_o,
    output logic [Bytes-1:0] par_o,
    output logic [Bytes-1:0] perr_o    // per byte, for the transfer driven one cycle earlier
);

  logic [DataW-1:0] data_flip;
  logic [Bytes-1:0] par_flip;
  logic             valid_q;
  logic [DataW-1:0] data_q;
  logic [Bytes-1:0] par_q;
  logic [Bytes-1:0] perr_q;
  logic [Bytes-1:0] perr_d;

  // INJECTION
  // An index past the parity bits flips nothing.
  always_comb begin
    data_flip = data_i;
    par_flip  = par_i;
    if (inj_en_i) begin
      for (int unsigned i = 0; i < DataW; i++) begin
        if (inj_bit_i == 9'(i)) begin
          data_flip[i] = ~data_i[i];
        end
      end
      for (int unsigned i = 0; i < Bytes; i++) begin
        if (inj_bit_i == 9'(DataW + i)) begin
          par_flip[i] = ~par_i[i];
        end
      end
    end
  end

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      par_q   <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        data_q <= data_flip;
        par_q  <= par_flip;
      end
    end
  end

  // EGRESS CHECK
  always_comb begin
    perr_d = '0;
    for (int unsigned i = 0; i < Bytes; i++) begin
      perr_d[i] = valid_q && !(^{data_q[8*i+:8], par_q[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q <= perr_d;
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;
  assign par_o   = par_q;
  assign perr_o  = perr_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_valid_known, valid_q)
  `CKB_ASSERT(a_perr_after_valid, (perr_q != '0) |-> $past(valid_q))

endmodule
