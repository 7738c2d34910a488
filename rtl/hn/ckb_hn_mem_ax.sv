// Memory address channel slice: one-line burst fields, control parity, injection and pin register.
module ckb_hn_mem_ax
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REQUEST
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [   MemIdW-1:0] in_id_i,
    input  logic [LineAddrW-1:0] in_laddr_i,
    input  logic [AddrBytes-1:0] in_apar_i,   // carried address parity

    // PINS
    output logic                   valid_o,
    input  logic                   ready_i,
    output logic [     MemIdW-1:0] id_o,
    output logic [      AddrW-1:0] addr_o,
    output logic [    AxiLenW-1:0] len_o,
    output logic [            2:0] size_o,
    output logic [            1:0] burst_o,
    output logic                   lock_o,
    output logic [            3:0] cache_o,
    output logic [            2:0] prot_o,
    output logic [            3:0] qos_o,
    output logic [  AddrBytes-1:0] addr_par_o,
    output logic [AxiCtlBytes-1:0] ctl_par_o,

    // SAFETY
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_inj_t inj_i,        // agent field unused
    // verilator lint_on UNUSEDSIGNAL
    input  logic        inj_yield_i,  // the other address channel takes the flip in this cycle
    output logic        inj_want_o,
    output logic        inj_fire_o
);

  localparam int unsigned CtlW = 8 * AxiCtlBytes;
  localparam logic [AxiLenW-1:0] LineLen = AxiLenW'(MemBeats - 1);
  localparam logic [2:0] LineSize = 3'd5;  // 32 bytes per beat

  // Address first and parity last, in the order of the injection bit numbers
  typedef struct packed {
    logic [AxiCtlBytes-1:0] cpar;
    logic [AddrBytes-1:0]   apar;
    logic [CtlW-1:0]        ctl;
    logic [AddrW-1:0]       addr;
  } xfer_t;

  localparam int unsigned XferW = $bits(xfer_t);

  logic  run_q;
  logic  slice_ready;
  xfer_t xfer;
  xfer_t flip_xfer;
  // The spare bits of the control bytes only reach the parity
  // verilator lint_off UNUSEDSIGNAL
  xfer_t pin_xfer;
  // verilator lint_on UNUSEDSIGNAL
  logic  inj_live;
  logic  inj_hit;
  logic  inj_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // BURST FIELDS AND PARITY
  always_comb begin
    xfer.addr = {in_laddr_i, {LineOffW{1'b0}}};
    xfer.ctl  = axi_ctl_bytes(in_id_i, LineLen, LineSize, AXI_BURST_INCR, 1'b0, 4'd0, 4'd0, 3'd0);
    xfer.apar = in_apar_i;
    for (int unsigned b = 0; b < AxiCtlBytes; b++) begin
      xfer.cpar[b] = odd_par8(xfer.ctl[8*b+:8]);
    end
  end

  // INJECTION
  assign inj_live = inj_i.armed && (inj_i.point == HINJ_MEM_AX) && !inj_fired_q;
  assign inj_hit = inj_live && !inj_yield_i;
  assign inj_want_o = inj_live && in_valid_i && in_ready_o;
  assign inj_fire_o = inj_hit && in_valid_i && in_ready_o;
  assign flip_xfer = inj_hit ? (xfer ^ (XferW'(1) << inj_i.bit_idx)) : xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  // PIN REGISTER
  ckb_skid #(
      .Width(XferW)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && in_ready_o),
      .in_ready_o (slice_ready),
      .in_data_i  (flip_xfer),
      .out_valid_o(valid_o),
      .out_ready_i(ready_i),
      .out_data_o (pin_xfer)
  );

  assign in_ready_o = slice_ready && run_q;
  assign addr_o = pin_xfer.addr;
  assign id_o = pin_xfer.ctl[MemIdW-1:0];
  assign len_o = pin_xfer.ctl[8*CtlParLen+:AxiLenW];
  assign burst_o = pin_xfer.ctl[8*CtlParShape+:2];
  assign size_o = pin_xfer.ctl[8*CtlParShape+2+:3];
  assign lock_o = pin_xfer.ctl[8*CtlParShape+5];
  assign qos_o = pin_xfer.ctl[8*CtlParAttr+:4];
  assign cache_o = pin_xfer.ctl[8*CtlParAttr+4+:4];
  assign prot_o = pin_xfer.ctl[8*CtlParProt+:3];
  assign addr_par_o = pin_xfer.apar;
  assign ctl_par_o = pin_xfer.cpar;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_HANDSHAKE(a_pins, valid_o, ready_i, pin_xfer)
  `CKB_ASSERT(a_no_ready_in_reset, !run_q |-> !in_ready_o)
  `CKB_ASSERT(a_fire_once, inj_fire_o |=> !inj_fire_o)
  `CKB_COVER(c_pins_stalled, valid_o && !ready_i)
  `CKB_COVER(c_inject, inj_fire_o)
  // verilator lint_on SYNCASYNCNET

endmodule
