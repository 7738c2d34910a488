// W ingress and line assembly under strobes, one beat per cycle.
module ckb_fe_wline
  import ckb_pkg::*;
  import ckb_fe_pkg::*;
#(
    parameter  int unsigned DataW   = 256,
    parameter  int unsigned PortIdx = 0,
    localparam int unsigned StrbW   = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // PINS
    input  logic               wvalid_i,
    output logic               wready_o,
    input  logic [  DataW-1:0] wdata_i,
    input  logic [  StrbW-1:0] wstrb_i,
    input  logic               wlast_i,
    input  logic [  StrbW-1:0] wdata_par_i,
    input  logic [StrbW/8-1:0] wstrb_par_i,
    input  logic               wlast_par_i,

    // BEAT PLACES
    input  logic                          beat_valid_i,
    output logic                          beat_ready_o,
    input  ckb_fe_beat_t                  beat_i,
    output logic                          beat_taken_o,
    output logic                          close_taken_o,
    output logic                          retire_o,
    output logic         [BurstBeatW-1:0] retire_beats_o,
    output logic         [  LineCntW-1:0] retire_lines_o,

    // LINES
    output logic       wline_valid_o,
    input  logic       wline_ready_i,
    output ckb_wline_t wline_o,
    output logic       busy_o,

    // SAFETY
    output ckb_fault_t fault_o,
    output ckb_fault_t wlast_fault_o,
    input  ckb_inj_t   inj_i,
    input  logic       inj_yield_i,    // another port takes the flip in this cycle
    output logic       inj_want_o,
    output logic       inj_fire_o
);

  localparam int unsigned XferW = 1 + StrbW / 8 + StrbW + 1 + StrbW + DataW;
  localparam int unsigned SliceDepth = 4;
  localparam int unsigned SliceCntW = $clog2(SliceDepth + 1);

  typedef struct packed {
    logic last_par;
    logic [StrbW/8-1:0] strb_par;
    logic [StrbW-1:0] data_par;
    logic last;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
  } xfer_t;

  typedef struct packed {
    logic [StrbW-1:0] data_par;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
  } beat_t;

  // The check result travels beside the beat through the slice
  typedef struct packed {
    logic  bad;
    logic  last_bad;  // WLAST itself cannot be trusted
    xfer_t xfer;
  } slot_t;

  logic run_q;
  logic take_pin;
  xfer_t pin_xfer, pin_q, checked;
  logic pin_valid_q;
  slot_t checked_slot, head_slot;
  logic [SliceCntW-1:0] slice_count;
  logic slice_room, slice_push_ready;
  logic  head_valid;
  // Strobe and WLAST parity are spent at the pin check
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inj_live, inj_hit, inj_fired_q;
  logic take;

  logic [StrbW-1:0] data_bad;
  logic [StrbW/8-1:0] strb_bad;
  logic pin_bad;
  logic last_bad;

  logic beat_valid_q;
  logic beat_bad_q;
  beat_t beat_q;
  // The retire counts act when a place is taken and are not needed in the merge
  /* verilator lint_off UNUSEDSIGNAL */
  ckb_fe_beat_t place_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_done;

  logic [LineBytes-1:0] mask_q;
  logic [LineBytes-1:0] lpar_q;
  logic [LineW-1:0] data_q;
  logic [LineBytes-1:0] hit, mask_m, lpar_m;
  logic [LineW-1:0] data_m;
  logic sent_q, bad_q, bad_now;

  logic emit;
  ckb_wline_t entry;
  logic out_ready;
  ckb_fault_t fault_q;
  logic wlast_off, wlast_fail_q;
  ckb_fault_t wlast_fault_q;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      pin_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      pin_valid_q <= take_pin;
    end
  end

  // The pin register always moves on, so the slice behind it keeps a place for it
  assign slice_room = ({1'b0, slice_count} + (SliceCntW + 1)'(pin_valid_q)) <
      (SliceCntW + 1)'(SliceDepth);
  assign wready_o = slice_room && run_q;
  assign take_pin = wvalid_i && wready_o;
  assign pin_xfer = {wlast_par_i, wstrb_par_i, wdata_par_i, wlast_i, wstrb_i, wdata_i};

  always_ff @(posedge clk_i) begin
    if (take_pin) begin
      pin_q <= pin_xfer;
    end
  end

  // INJECTION
  assign inj_live = inj_i.armed && (inj_i.point == INJ_W) && !inj_fired_q;
  assign inj_hit = inj_live && !inj_yield_i;
  assign inj_want_o = inj_live && pin_valid_q;
  assign inj_fire_o = inj_hit && pin_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  assign checked = inj_hit ? (pin_q ^ (XferW'(1) << inj_i.bit_idx)) : pin_q;

  // PARITY CHECK
  for (genvar i = 0; i < StrbW; i++) begin : g_data_chk
    assign data_bad[i] = par_bad(checked.data[8*i+:8], checked.data_par[i]);
  end
  for (genvar j = 0; j < StrbW / 8; j++) begin : g_strb_chk
    assign strb_bad[j] = par_bad(checked.strb[8*j+:8], checked.strb_par[j]);
  end
  assign last_bad = par_bad(8'(checked.last), checked.last_par);
  assign pin_bad = (|data_bad) || (|strb_bad) || last_bad;
  assign checked_slot = '{bad: pin_bad, last_bad: last_bad, xfer: checked};

  // SLICE
  ckb_fifo #(
      .Width($bits(slot_t)),
      .Depth(SliceDepth)
  ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pin_valid_q),
      .push_ready_o(slice_push_ready),
      .push_data_i (checked_slot),
      .pop_valid_o (head_valid),
      .pop_ready_i (take),
      .pop_data_o  (head_slot),
      .count_o     (slice_count)
  );

  assign head = head_slot.xfer;

  // A beat moves on only together with its place in the line
  assign take = head_valid && beat_valid_i && (!beat_valid_q || beat_done);
  assign beat_ready_o = take && ((beat_i.act != ACT_MUTE) || head.last);
  assign beat_taken_o = take && (beat_i.act != ACT_MUTE);
  assign close_taken_o = take && beat_i.close;
  assign retire_o = beat_ready_o && beat_i.last && (beat_i.act != ACT_DO);
  assign retire_beats_o = beat_i.retire_beats;
  assign retire_lines_o = beat_i.retire_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (take) begin
        beat_valid_q <= 1'b1;
      end else if (beat_done) begin
        beat_valid_q <= 1'b0;
      end
      fault_q <= '{valid: pin_valid_q && pin_bad, code: FC_W_PAR, index: 8'(PortIdx)};
    end
  end

  // WLAST CHECK
  // WLAST is compared with the place counted from LEN. After the first disagreement the port's
  // beats can no longer be paired with their bursts, so every later beat counts as bad until reset.
  assign wlast_off = take && (beat_i.act != ACT_MUTE) && !head_slot.last_bad &&
      (head.last != beat_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wlast_fail_q  <= 1'b0;
      wlast_fault_q <= '0;
    end else begin
      wlast_fail_q  <= wlast_fail_q || wlast_off;
      wlast_fault_q <= '{valid: wlast_off && !wlast_fail_q, code: FC_WLAST, index: 8'(PortIdx)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beat_q <= '{data_par: head.data_par, strb: head.strb, data: head.data};
      beat_bad_q <= head_slot.bad || wlast_off || wlast_fail_q;
      place_q <= beat_i;
    end
  end

  assign fault_o = fault_q;
  assign wlast_fault_o = wlast_fault_q;

  // MERGE
  for (genvar i = 0; i < LineBytes; i++) begin : g_lane
    assign hit[i] = (place_q.act == ACT_DO) && (place_q.part == 2'(i / StrbW)) &&
        beat_q.strb[i%StrbW];
    assign mask_m[i] = mask_q[i] || hit[i];
    assign lpar_m[i] = hit[i] ? !beat_q.data_par[i%StrbW] : lpar_q[i];
    assign data_m[8*i+:8] = hit[i] ? beat_q.data[8*(i%StrbW)+:8] : data_q[8*i+:8];
  end

  assign bad_now = bad_q || beat_bad_q;

  // ENTRY
  always_comb begin
    entry = '{
        kind: (mask_m != '0) ? WL_WRITE : WL_NULL,
        first: !sent_q,
        last: place_q.last,
        resp: AXI_RESP_OKAY,
        port: PortW'(PortIdx),
        id: place_q.id,
        laddr: place_q.laddr,
        apar: place_q.apar,
        mask: mask_m,
        lpar: lpar_m | ~mask_m,
        data: '0
    };
    for (int unsigned i = 0; i < LineBytes; i++) begin
      entry.data[8*i+:8] = mask_m[i] ? data_m[8*i+:8] : 8'h00;
    end
    emit = place_q.close;
    if (place_q.act != ACT_DO || bad_now) begin
      entry.kind = WL_DROP;
      entry.resp = (place_q.act == ACT_DO) ? AXI_RESP_SLVERR : place_q.resp;
      entry.last = 1'b1;
      entry.mask = '0;
      entry.lpar = '1;
      entry.data = '0;
      emit = place_q.last && (place_q.act != ACT_MUTE);
    end
  end

  assign beat_done = beat_valid_q && (!emit || out_ready);

  // LINE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      sent_q <= 1'b0;
      bad_q  <= 1'b0;
    end else if (beat_done) begin
      mask_q <= place_q.close ? '0 : mask_m;
      sent_q <= !place_q.last && (sent_q || emit);
      bad_q  <= !place_q.last && bad_now;
    end
  end

  // Lane data and parity need no reset because the mask qualifies them
  always_ff @(posedge clk_i) begin
    if (beat_done) begin
      data_q <= data_m;
      lpar_q <= lpar_m;
    end
  end

  ckb_skid #(
      .Width($bits(ckb_wline_t))
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_q && emit),
      .in_ready_o (out_ready),
      .in_data_i  (entry),
      .out_valid_o(wline_valid_o),
      .out_ready_i(wline_ready_i),
      .out_data_o (wline_o)
  );

  assign busy_o = beat_valid_q || wline_valid_o || (mask_q != '0) || sent_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_slice_never_full, pin_valid_q |-> slice_push_ready)
  `CKB_ASSERT_HANDSHAKE(a_wline, wline_valid_o, wline_ready_i, wline_o)
  `CKB_ASSERT(a_drop_is_last, wline_valid_o && (wline_o.kind == WL_DROP) |-> wline_o.last)
  `CKB_ASSERT(a_line_lanes_clean, wline_valid_o |-> ((wline_o.lpar | wline_o.mask) == '1))
  `CKB_ASSERT(a_wlast_fail_sticky, wlast_fail_q |=> wlast_fail_q)
  `CKB_ASSERT(a_no_write_after_wlast_fail,
              beat_valid_q && wlast_fail_q |-> (entry.kind != WL_WRITE))

endmodule
