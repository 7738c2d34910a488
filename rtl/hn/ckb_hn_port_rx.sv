// Inbound pin register, bit-flip injection and a registered parity check per byte.
module ckb_hn_port_rx #(
    parameter int unsigned Bytes = 32,
    parameter logic [Bytes-1:0] HdrMask = '1,  // bytes whose error drops the transfer
    localparam int unsigned DataW = 8 * Bytes
) (
    input logic clk_i,
    input logic rst_ni,

    // PINS
    input logic             valid_i,
    input logic [DataW-1:0] data_i,
    input logic [Bytes-1:0] par_i,

    // PIN STAGE
    input  logic                   accept_i,    // link up while the pins are sampled
    input  logic                   up_i,
    input  logic [DataW+Bytes-1:0] flip_i,      // {parity, data} order
    output logic                   arrive_o,    // transfer in the pin register, link still up
    output logic [      DataW-1:0] pin_data_o,
    input  logic                   take_i,      // arrival that holds a credit

    // CHECK STAGE
    output logic             valid_o,
    output logic [DataW-1:0] data_o,
    output logic [Bytes-1:0] par_o,
    output logic             hdr_err_o,
    output logic             data_err_o
);

  logic             pin_valid_q;
  logic [DataW-1:0] pin_data_q;
  logic [Bytes-1:0] pin_par_q;
  logic [DataW-1:0] data_flip;
  logic [Bytes-1:0] par_flip;
  logic [Bytes-1:0] byte_err;
  logic             chk_valid_q;
  logic [DataW-1:0] chk_data_q;
  logic [Bytes-1:0] chk_par_q;
  logic             hdr_err_q;
  logic             data_err_q;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
    end else begin
      pin_valid_q <= valid_i && accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      pin_data_q <= data_i;
      pin_par_q  <= par_i;
    end
  end

  // INJECTION
  assign data_flip  = pin_data_q ^ flip_i[DataW-1:0];
  assign par_flip   = pin_par_q ^ flip_i[DataW+:Bytes];
  assign arrive_o   = pin_valid_q && up_i;
  assign pin_data_o = data_flip;

  // PARITY CHECK
  always_comb begin
    for (int unsigned i = 0; i < Bytes; i++) begin
      byte_err[i] = !(^{data_flip[8*i+:8], par_flip[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      hdr_err_q   <= 1'b0;
      data_err_q  <= 1'b0;
    end else begin
      chk_valid_q <= take_i;
      hdr_err_q   <= take_i && ((byte_err & HdrMask) != '0);
      data_err_q  <= take_i && ((byte_err & ~HdrMask) != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      chk_data_q <= data_flip;
      chk_par_q  <= par_flip;
    end
  end

  assign valid_o    = chk_valid_q;
  assign data_o     = chk_data_q;
  assign par_o      = chk_par_q;
  assign hdr_err_o  = hdr_err_q;
  assign data_err_o = data_err_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_pin_valid_known, pin_valid_q)
  `CKB_ASSERT(a_take_on_arrival, take_i |-> arrive_o)
  `CKB_ASSERT(a_err_with_valid, (hdr_err_q || data_err_q) |-> chk_valid_q)

endmodule
