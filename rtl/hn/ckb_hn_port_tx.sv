// Outbound pin register with bit-flip injection and a registered parity check of what it drives.
module ckb_hn_port_tx #(
    parameter int unsigned Bytes = 32,
    parameter logic [Bytes-1:0] CheckMask = '1,  // bytes whose parity is checked at egress
    localparam int unsigned DataW = 8 * Bytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   valid_i,
    input logic [      DataW-1:0] data_i,
    input logic [      Bytes-1:0] par_i,
    input logic [DataW+Bytes-1:0] flip_i,   // {parity, data} order

    output logic             valid_o,
    output logic [DataW-1:0] data_o,
    output logic [Bytes-1:0] par_o,
    output logic             perr_o    // for the transfer driven one cycle earlier
);

  logic             valid_q;
  logic [DataW-1:0] data_q;
  logic [Bytes-1:0] par_q;
  logic [Bytes-1:0] byte_err;
  logic             perr_q;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      par_q   <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        data_q <= data_i ^ flip_i[DataW-1:0];
        par_q  <= par_i ^ flip_i[DataW+:Bytes];
      end
    end
  end

  // EGRESS CHECK
  always_comb begin
    for (int unsigned i = 0; i < Bytes; i++) begin
      byte_err[i] = !(^{data_q[8*i+:8], par_q[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= valid_q && ((byte_err & CheckMask) != '0);
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;
  assign par_o   = par_q;
  assign perr_o  = perr_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_valid_known, valid_q)
  `CKB_ASSERT(a_perr_after_valid, perr_q |-> $past(valid_q))

endmodule
