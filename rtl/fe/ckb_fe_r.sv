// R egress slice: half-row select, header parity and the egress checks of header and data.
module ckb_fe_r
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW = 6,
    parameter int unsigned PortIdx = 0,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // FROM THE READ ENGINE
    input  logic                      r_valid_i,
    output logic                      r_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // a narrow port uses the low ID bits
    input  logic      [   AxiIdW-1:0] r_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [    HalfW-1:0] r_data_i,
    input  logic      [HalfBytes-1:0] r_par_i,
    input  ckb_resp_e                 r_resp_i,
    input  logic                      r_last_i,
    input  logic                      r_upper_i,

    // PINS
    output logic             rvalid_o,
    input  logic             rready_i,
    output logic [  IdW-1:0] rid_o,
    output logic [DataW-1:0] rdata_o,
    output logic [      1:0] rresp_o,
    output logic             rlast_o,
    output logic [StrbW-1:0] rdata_par_o,
    output logic [      1:0] rctl_par_o,

    // SAFETY
    output ckb_fault_t fault_o,
    input  ckb_inj_t   inj_i,
    input  logic       inj_yield_i,  // another port takes the flip in this cycle
    output logic       inj_want_o,
    output logic       inj_fire_o
);

  typedef struct packed {
    logic [1:0] par;
    logic last;
    logic [1:0] resp;
    logic [IdW-1:0] id;
  } hdr_t;

  // Header in the low bits, so injection bit numbers follow the documented order
  typedef struct packed {
    logic [StrbW-1:0] par;
    logic [DataW-1:0] data;
    hdr_t hdr;
  } beat_t;

  localparam int unsigned BeatW = $bits(beat_t);

  logic run_q;
  logic slice_ready;
  hdr_t hdr;
  beat_t in_beat, flip_beat, pin_beat;
  logic inj_live, inj_hit, inj_fired_q;
  logic id_bad, ctl_bad, hdr_bad;
  logic [StrbW-1:0] lane_bad;
  logic data_bad;
  logic held_q;  // the beat on the pins was already checked
  ckb_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // PARITY AND INJECTION
  assign hdr.id = IdW'(r_id_i);
  assign hdr.resp = r_resp_i;
  assign hdr.last = r_last_i;
  assign hdr.par = {odd_par8({5'b0, r_last_i, r_resp_i}), odd_par8(8'(IdW'(r_id_i)))};

  assign inj_live = inj_i.armed && (inj_i.point == INJ_R) && !inj_fired_q;
  assign inj_hit = inj_live && !inj_yield_i;
  assign inj_want_o = inj_live && r_valid_i && r_ready_o;
  assign flip_beat = inj_hit ? (in_beat ^ (BeatW'(1) << inj_i.bit_idx)) : in_beat;
  assign inj_fire_o = inj_hit && r_valid_i && r_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  // HALF-ROW SELECT
  if (DataW == HalfW) begin : g_full_row
    // A full-width port takes the whole row
    logic unused_upper;
    assign unused_upper = r_upper_i;
    assign in_beat = '{par: r_par_i, data: r_data_i, hdr: hdr};
  end else begin : g_half_row
    assign in_beat = '{
            par: r_upper_i ? r_par_i[HalfBytes-1-:StrbW] : r_par_i[StrbW-1:0],
            data: r_upper_i ? r_data_i[HalfW-1-:DataW] : r_data_i[DataW-1:0],
            hdr: hdr
        };
  end

  // OUTPUT SLICE
  ckb_skid #(
      .Width(BeatW)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_valid_i && r_ready_o),
      .in_ready_o (slice_ready),
      .in_data_i  (flip_beat),
      .out_valid_o(rvalid_o),
      .out_ready_i(rready_i),
      .out_data_o (pin_beat)
  );

  assign r_ready_o = slice_ready && run_q;
  assign rid_o = pin_beat.hdr.id;
  assign rresp_o = pin_beat.hdr.resp;
  assign rlast_o = pin_beat.hdr.last;
  assign rctl_par_o = pin_beat.hdr.par;
  assign rdata_o = pin_beat.data;
  assign rdata_par_o = pin_beat.par;

  // EGRESS CHECK
  // A beat is checked once, in its first cycle on the pins, so a stalled master cannot delay the
  // report.
  assign id_bad = par_bad(8'(pin_beat.hdr.id), pin_beat.hdr.par[0]);
  assign ctl_bad = par_bad({5'b0, pin_beat.hdr.last, pin_beat.hdr.resp}, pin_beat.hdr.par[1]);
  assign hdr_bad = id_bad || ctl_bad;

  for (genvar lane = 0; lane < StrbW; lane++) begin : g_lane
    assign lane_bad[lane] = par_bad(pin_beat.data[8*lane+:8], pin_beat.par[lane]);
  end

  // Only an OKAY beat vouches for its data. An error beat carries its data as received or stored,
  // and a beat with a bad header reports the header alone because its response is not trusted.
  assign data_bad = |lane_bad && !hdr_bad && (pin_beat.hdr.resp == AXI_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      held_q  <= 1'b0;
    end else begin
      held_q <= rvalid_o && !rready_i;
      fault_q <= '{
          valid: rvalid_o && !held_q && (hdr_bad || data_bad),
          code: hdr_bad ? FC_R_HDR_PAR : FC_R_DATA_PAR,
          index: 8'(PortIdx)
      };
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_HANDSHAKE(a_r, rvalid_o, rready_i, pin_beat)
  `CKB_ASSERT(a_no_ready_in_reset, !run_q |-> !r_ready_o)
  `CKB_COVER(c_data_fault, fault_q.valid && (fault_q.code == FC_R_DATA_PAR))

endmodule
