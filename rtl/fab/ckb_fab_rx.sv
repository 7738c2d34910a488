// Inbound pin register, bit-flip injection and a registered parity check per byte.
module ckb_fab_rx #(
    parameter int unsigned Bytes = 32,
    parameter logic [Bytes-1:0] HdrMask = '1,  // bytes whose error drops the flit
    localparam int unsigned DataW = 8 * Bytes
) (
    input logic clk_i,
    input logic rst_ni,

    // PINS
    input logic             valid_i,
    input logic [DataW-1:0] data_i,
    input logic [Bytes-1:0] par_i,

    // ARRIVAL
    input  logic       accept_i,   // link up
    output logic       arrive_o,   // flit in the pin register
    input  logic       drop_i,     // arrival without a credit
    input  logic       inj_en_i,
    input  logic [8:0] inj_bit_i,
    output logic       inj_fire_o,

    // CHECKED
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
  logic             take;
  logic             chk_valid_q;
  logic [DataW-1:0] chk_data_q;
  logic [Bytes-1:0] chk_par_q;
  logic             hdr_err_q;
  logic             data_err_q;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
      pin_data_q  <= '0;
      pin_par_q   <= '0;
    end else begin
      pin_valid_q <= valid_i;
      if (valid_i) begin
        pin_data_q <= data_i;
        pin_par_q  <= par_i;
      end
    end
  end

  assign arrive_o = pin_valid_q && accept_i;
  assign take = arrive_o && !drop_i;
  assign inj_fire_o = take && inj_en_i;

  // INJECTION
  always_comb begin
    data_flip = pin_data_q;
    par_flip  = pin_par_q;
    if (inj_en_i) begin
      for (int unsigned i = 0; i < DataW; i++) begin
        if (inj_bit_i == 9'(i)) begin
          data_flip[i] = ~pin_data_q[i];
        end
      end
      for (int unsigned i = 0; i < Bytes; i++) begin
        if (inj_bit_i == 9'(DataW + i)) begin
          par_flip[i] = ~pin_par_q[i];
        end
      end
    end
  end

  // PARITY CHECK
  always_comb begin
    for (int unsigned i = 0; i < Bytes; i++) begin
      byte_err[i] = !(^{data_flip[8*i+:8], par_flip[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      chk_data_q  <= '0;
      chk_par_q   <= '0;
      hdr_err_q   <= 1'b0;
      data_err_q  <= 1'b0;
    end else begin
      chk_valid_q <= take;
      hdr_err_q   <= take && ((byte_err & HdrMask) != '0);
      data_err_q  <= take && ((byte_err & ~HdrMask) != '0);
      if (take) begin
        chk_data_q <= data_flip;
        chk_par_q  <= par_flip;
      end
    end
  end

  assign valid_o    = chk_valid_q;
  assign data_o     = chk_data_q;
  assign par_o      = chk_par_q;
  assign hdr_err_o  = hdr_err_q;
  assign data_err_o = data_err_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_pin_valid_known, pin_valid_q)
  `CKB_ASSERT(a_err_with_valid, (hdr_err_q || data_err_q) |-> chk_valid_q)

endmodule
