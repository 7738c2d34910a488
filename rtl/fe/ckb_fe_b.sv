// B egress slice with header parity and its egress check.
module ckb_fe_b
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned IdW = 6,
    parameter int unsigned PortIdx = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // FROM THE WRITE ENGINE
    input  logic                   b_valid_i,
    output logic                   b_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // a narrow port uses the low ID bits
    input  logic      [AxiIdW-1:0] b_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ckb_resp_e              b_resp_i,

    // PINS
    output logic           bvalid_o,
    input  logic           bready_i,
    output logic [IdW-1:0] bid_o,
    output logic [    1:0] bresp_o,
    output logic [    1:0] bpar_o,

    // SAFETY
    output ckb_fault_t fault_o,
    input  ckb_inj_t   inj_i,
    input  logic       inj_yield_i,  // another port takes the flip in this cycle
    output logic       inj_want_o,
    output logic       inj_fire_o
);

  localparam int unsigned HdrW = 2 + 2 + IdW;

  typedef struct packed {
    logic [1:0] par;
    logic [1:0] resp;
    logic [IdW-1:0] id;
  } hdr_t;

  logic run_q;
  logic slice_ready;
  hdr_t hdr, hdr_flip, pin_hdr;
  logic inj_live, inj_hit, inj_fired_q;
  logic id_bad, ctl_bad, hdr_bad;
  logic held_q;  // the header on the pins was already checked
  ckb_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // PARITY AND INJECTION
  assign hdr.id = IdW'(b_id_i);
  assign hdr.resp = b_resp_i;
  assign hdr.par = {odd_par8(8'(b_resp_i)), odd_par8(8'(IdW'(b_id_i)))};

  assign inj_live = inj_i.armed && (inj_i.point == INJ_B) && !inj_fired_q;
  assign inj_hit = inj_live && !inj_yield_i;
  assign inj_want_o = inj_live && b_valid_i && b_ready_o;
  assign hdr_flip = inj_hit ? (hdr ^ (HdrW'(1) << inj_i.bit_idx)) : hdr;
  assign inj_fire_o = inj_hit && b_valid_i && b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  // OUTPUT SLICE
  ckb_skid #(
      .Width(HdrW)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_valid_i && b_ready_o),
      .in_ready_o (slice_ready),
      .in_data_i  (hdr_flip),
      .out_valid_o(bvalid_o),
      .out_ready_i(bready_i),
      .out_data_o (pin_hdr)
  );

  assign b_ready_o = slice_ready && run_q;
  assign bid_o = pin_hdr.id;
  assign bresp_o = pin_hdr.resp;
  assign bpar_o = pin_hdr.par;

  // EGRESS CHECK
  // A header is checked once, in its first cycle on the pins, so a stalled master cannot delay
  // the report.
  assign id_bad = par_bad(8'(pin_hdr.id), pin_hdr.par[0]);
  assign ctl_bad = par_bad(8'(pin_hdr.resp), pin_hdr.par[1]);
  assign hdr_bad = id_bad || ctl_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      held_q  <= 1'b0;
    end else begin
      held_q  <= bvalid_o && !bready_i;
      fault_q <= '{valid: bvalid_o && !held_q && hdr_bad, code: FC_B_EGR_PAR, index: 8'(PortIdx)};
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_HANDSHAKE(a_b, bvalid_o, bready_i, pin_hdr)
  `CKB_ASSERT(a_no_ready_in_reset, !run_q |-> !b_ready_o)

endmodule
