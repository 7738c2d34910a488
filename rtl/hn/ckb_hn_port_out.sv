// Outbound channels of one agent port: SNP, RSP and DAT out under the agent's credits.
module ckb_hn_port_out
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic up_i,
    input logic live_i,
    input logic sink_i,  // link not up: requests are taken and dropped

    // PINS
    output logic                   snp_valid_o,
    output logic [      FlitW-1:0] snp_flit_o,
    output logic [  FlitBytes-1:0] snp_par_o,
    input  logic                   snp_crd_i,
    output logic                   rsp_valid_o,
    output logic [      FlitW-1:0] rsp_flit_o,
    output logic [  FlitBytes-1:0] rsp_par_o,
    input  logic                   rsp_crd_i,
    output logic                   dato_valid_o,
    output logic [    DatHdrW-1:0] dato_hdr_o,
    output logic [DatHdrBytes-1:0] dato_hpar_o,
    output logic [      HalfW-1:0] dato_data_o,
    output logic [  FlitBytes-1:0] dato_dpar_o,
    input  logic                   dato_crd_i,

    // REQUESTS
    input  logic                         snp_valid_i,
    input  ckb_hn_snp_t                  snp_i,
    output logic                         snp_ready_o,
    output logic                         snp_room_o,    // a snoop picked now will be taken
    input  logic         [NumRspSrc-1:0] rsp_valid_i,
    input  ckb_hn_rsp_t  [NumRspSrc-1:0] rsp_i,
    output logic         [NumRspSrc-1:0] rsp_ready_o,
    output logic                         grant_sent_o,  // a table grant was sent a cycle ago
    output logic                         rsp_stall_o,   // up with no RSP credit
    output logic                         rsp_wait_o,    // an answer had no RSP credit, a cycle ago
    input  logic                         dato_valid_i,
    input  ckb_hn_beat_t                 dato_i,
    output logic                         dato_ready_o,
    input  logic                         dato_rsv_i,    // a beat for this agent picked a cycle ago
    output logic                         dato_room_o,   // a beat picked now has a credit

    // INJECTION
    input  logic [FlitInjW-1:0] flit_flip_i,
    input  logic [ DatInjW-1:0] dat_flip_i,     // pin register order
    input  logic                snp_inj_en_i,
    input  logic                rsp_inj_en_i,
    input  logic                dato_inj_en_i,
    output logic                inj_fire_o,

    // FAULT EVENTS
    output logic overflow_o,
    output logic egress_err_o
);

  // SNP
  // Twice the answer queues, so that the room's two cycles of lag still let one agent take a
  // snoop every cycle.
  localparam int unsigned SnpDepth = 2 * OutDepth;
  localparam int unsigned SnpCntW = $clog2(SnpDepth + 1);

  logic                      snp_avail;
  logic                      snp_over;
  logic                      snp_q_valid;
  ckb_hn_snp_t               snp_head;
  logic                      snp_push_ready;
  logic                      snp_send;
  logic                      snp_bypass;
  logic                      snp_push;
  logic                      snp_pop;
  ckb_hn_snp_t               snp_pick;
  ckb_flit_t                 snp_flit;
  logic                      snp_perr;
  logic        [SnpCntW-1:0] snp_count;

  ckb_fifo #(
      .Width($bits(ckb_hn_snp_t)),
      .Depth(SnpDepth)
  ) u_snp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!up_i),
      .push_valid_i(snp_push),
      .push_ready_o(snp_push_ready),
      .push_data_i (snp_i),
      .pop_valid_o (snp_q_valid),
      .pop_ready_i (snp_pop),
      .pop_data_o  (snp_head),
      .count_o     (snp_count)
  );

  // An empty queue lets the request go straight to the pin register.
  assign snp_ready_o = sink_i || (up_i && snp_push_ready);
  assign snp_send    = up_i && snp_avail && (snp_q_valid || snp_valid_i);
  assign snp_pop     = snp_send && snp_q_valid;
  assign snp_bypass  = snp_send && !snp_q_valid;
  assign snp_push    = up_i && snp_valid_i && snp_push_ready && !snp_bypass;
  assign snp_pick    = snp_q_valid ? snp_head : snp_i;

  // SNP ROOM
  // The transaction table registers this output before its snoop pick, so a snoop picked on the
  // room shown in one cycle arrives two cycles later. Room is shown only for a free entry beyond
  // the snoops that the room of this cycle and the cycle before may still bring.
  logic [SnpCntW-1:0] snp_free;
  logic [SnpCntW-1:0] snp_owed;
  logic               snp_room_q;
  logic               snp_shown_q;

  assign snp_free = SnpCntW'(SnpDepth) - (snp_count + SnpCntW'(snp_push) - SnpCntW'(snp_pop));
  assign snp_owed = SnpCntW'(snp_room_o) + SnpCntW'(snp_shown_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_room_q  <= 1'b0;
      snp_shown_q <= 1'b0;
    end else begin
      snp_room_q  <= up_i && (snp_free > snp_owed);
      snp_shown_q <= snp_room_o;
    end
  end

  assign snp_room_o = sink_i || snp_room_q;

  always_comb begin
    snp_flit      = '0;
    snp_flit.op   = OP_SNP_INV;
    snp_flit.txn  = snp_pick.tag;
    snp_flit.addr = {snp_pick.laddr, {LineOffW{1'b0}}};
  end

  ckb_hn_port_crd_out u_snp_crd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crd_i     (snp_crd_i),
      .up_i      (up_i),
      .take_i    (snp_send),
      .avail_o   (snp_avail),
      .overflow_o(snp_over)
  );

  ckb_hn_port_tx #(
      .Bytes(FlitBytes)
  ) u_snp_tx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(snp_send && live_i),
      .data_i (snp_flit),
      .par_i  (odd_par_flit(snp_flit)),
      .flip_i (snp_inj_en_i ? flit_flip_i : '0),
      .valid_o(snp_valid_o),
      .data_o (snp_flit_o),
      .par_o  (snp_par_o),
      .perr_o (snp_perr)
  );

  // RSP
  // Each source keeps its own order. The two alternate when both wait.
  logic        [        NumRspSrc-1:0] rsp_q_valid;
  ckb_hn_rsp_t [        NumRspSrc-1:0] rsp_head;
  logic        [        NumRspSrc-1:0] rsp_push_ready;
  logic        [        NumRspSrc-1:0] rsp_cand;
  logic        [        NumRspSrc-1:0] rsp_gnt;
  logic        [        NumRspSrc-1:0] rsp_pop;
  logic        [        NumRspSrc-1:0] rsp_bypass;
  logic        [        NumRspSrc-1:0] rsp_push;
  logic                                rsp_avail;
  logic                                rsp_over;
  logic                                rsp_send;
  ckb_hn_rsp_t                         rsp_pick;
  ckb_flit_t                           rsp_flit;
  logic                                rsp_perr;
  logic                                rsp_gnt_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic        [$clog2(NumRspSrc)-1:0] rsp_gnt_idx;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < NumRspSrc; s++) begin : g_rsp_src
    // Occupancy output unused
    // verilator lint_off PINCONNECTEMPTY
    ckb_fifo #(
        .Width($bits(ckb_hn_rsp_t)),
        .Depth(OutDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (!up_i),
        .push_valid_i(rsp_push[s]),
        .push_ready_o(rsp_push_ready[s]),
        .push_data_i (rsp_i[s]),
        .pop_valid_o (rsp_q_valid[s]),
        .pop_ready_i (rsp_pop[s]),
        .pop_data_o  (rsp_head[s]),
        .count_o     ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign rsp_ready_o[s] = sink_i || (up_i && rsp_push_ready[s]);
    assign rsp_cand[s]    = rsp_q_valid[s] || rsp_valid_i[s];
    assign rsp_pop[s]     = rsp_gnt[s] && rsp_q_valid[s];
    assign rsp_bypass[s]  = rsp_gnt[s] && !rsp_q_valid[s];
    assign rsp_push[s]    = up_i && rsp_valid_i[s] && rsp_push_ready[s] && !rsp_bypass[s];
  end

  ckb_rr_arb #(
      .N(NumRspSrc)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      ((up_i && rsp_avail) ? rsp_cand : '0),
      .advance_i  (rsp_send),
      .gnt_o      (rsp_gnt),
      .gnt_idx_o  (rsp_gnt_idx),
      .gnt_valid_o(rsp_gnt_valid)
  );

  assign rsp_send = rsp_gnt_valid;

  // The table ends a get-ownership on the sent report. While an answer here has no credit, the
  // table times the waits for this agent's release-class messages.
  logic grant_sent_q;
  logic rsp_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_sent_q <= 1'b0;
      rsp_wait_q   <= 1'b0;
    end else begin
      grant_sent_q <= rsp_send && rsp_gnt[RspSrcTrk] && (rsp_pick.op == OP_GRANT);
      rsp_wait_q   <= up_i && !rsp_avail && (rsp_cand != '0);
    end
  end

  assign grant_sent_o = grant_sent_q;
  assign rsp_stall_o  = up_i && !rsp_avail;
  assign rsp_wait_o   = rsp_wait_q;

  always_comb begin
    rsp_pick = '0;
    for (int unsigned s = 0; s < NumRspSrc; s++) begin
      rsp_pick |= {$bits(ckb_hn_rsp_t) {rsp_gnt[s]}} & (rsp_q_valid[s] ? rsp_head[s] : rsp_i[s]);
    end
  end

  always_comb begin
    rsp_flit        = '0;
    rsp_flit.op     = rsp_pick.op;
    rsp_flit.err    = rsp_pick.err;
    rsp_flit.txn    = rsp_pick.txn;
    rsp_flit.addr   = {rsp_pick.laddr, {LineOffW{1'b0}}};
    rsp_flit.domain = rsp_pick.domain;
    rsp_flit.seq    = rsp_pick.seq;
  end

  ckb_hn_port_crd_out u_rsp_crd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crd_i     (rsp_crd_i),
      .up_i      (up_i),
      .take_i    (rsp_send),
      .avail_o   (rsp_avail),
      .overflow_o(rsp_over)
  );

  ckb_hn_port_tx #(
      .Bytes(FlitBytes)
  ) u_rsp_tx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsp_send && live_i),
      .data_i (rsp_flit),
      .par_i  (odd_par_flit(rsp_flit)),
      .flip_i (rsp_inj_en_i ? flit_flip_i : '0),
      .valid_o(rsp_valid_o),
      .data_o (rsp_flit_o),
      .par_o  (rsp_par_o),
      .perr_o (rsp_perr)
  );

  // DAT OUT
  logic                           dato_avail;
  logic                           dato_over;
  logic                           dato_send;
  ckb_dat_hdr_t                   dato_hdr;
  logic         [DatHdrBytes-1:0] dato_hpar;
  logic         [    DatBits-1:0] dato_tx_data;
  logic         [   DatBytes-1:0] dato_tx_par;
  logic                           dato_perr;

  assign dato_ready_o = sink_i || (up_i && dato_avail);
  assign dato_send    = up_i && dato_avail && dato_valid_i;

  // DAT OUT ROOM
  // A beat takes its credit when the memory port picks it, so a beat that reaches this port
  // always finds one, and a beat held back by this agent never blocks the memory port's queue.
  // The free count sees a pick one cycle after it, and this register is read one cycle later, so
  // it shows room as the snoop room does.
  logic dato_crd_q;
  logic [CrdW-1:0] dato_free_q, dato_free_d;
  logic dato_room_q;

  always_comb begin
    dato_free_d = dato_free_q + CrdW'(dato_crd_q && (dato_free_q != CrdW'(CrdMax))) -
        CrdW'(dato_rsv_i);
    if (!up_i) begin
      dato_free_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dato_crd_q  <= 1'b0;
      dato_free_q <= '0;
      dato_room_q <= 1'b0;
    end else begin
      dato_crd_q  <= dato_crd_i;
      dato_free_q <= dato_free_d;
      dato_room_q <= up_i && ((dato_free_d >= CrdW'(2)) || ((dato_free_d != '0) && !dato_room_o));
    end
  end

  assign dato_room_o = sink_i || dato_room_q;

  always_comb begin
    dato_hdr      = '0;
    dato_hdr.txn  = dato_i.txn;
    dato_hdr.err  = dato_i.err;
    dato_hdr.beat = dato_i.beat;
    for (int unsigned i = 0; i < DatHdrBytes; i++) begin
      dato_hpar[i] = odd_par8(dato_hdr[8*i+:8]);
    end
  end

  ckb_hn_port_crd_out u_dato_crd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crd_i     (dato_crd_i),
      .up_i      (up_i),
      .take_i    (dato_send),
      .avail_o   (dato_avail),
      .overflow_o(dato_over)
  );

  // Data parity is carried from memory and was checked there, so only the header is checked.
  ckb_hn_port_tx #(
      .Bytes    (DatBytes),
      .CheckMask(DatHdrMask)
  ) u_dato_tx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dato_send && live_i),
      .data_i ({dato_hdr, dato_i.data}),
      .par_i  ({dato_hpar, dato_i.dpar}),
      .flip_i (dato_inj_en_i ? dat_flip_i : '0),
      .valid_o(dato_valid_o),
      .data_o (dato_tx_data),
      .par_o  (dato_tx_par),
      .perr_o (dato_perr)
  );

  assign dato_data_o = dato_tx_data[HalfW-1:0];
  assign dato_hdr_o = dato_tx_data[HalfW+:DatHdrW];
  assign dato_dpar_o = dato_tx_par[HalfBytes-1:0];
  assign dato_hpar_o = dato_tx_par[HalfBytes+:DatHdrBytes];

  // INJECTION AND FAULT EVENTS
  assign inj_fire_o = live_i &&
      ((snp_inj_en_i && snp_send) || (rsp_inj_en_i && rsp_send) || (dato_inj_en_i && dato_send));
  assign overflow_o = snp_over || rsp_over || dato_over;
  assign egress_err_o = snp_perr || rsp_perr || dato_perr;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_snp_room, snp_push |-> snp_push_ready)
  `CKB_ASSERT(a_snp_one_way, !(snp_pop && snp_bypass))
  `CKB_ASSERT(a_snp_count, snp_count <= SnpCntW'(SnpDepth))
  `CKB_ASSERT(a_rsp_onehot, $onehot0(rsp_gnt))
  `CKB_ASSERT(a_rsp_room, (rsp_push & ~rsp_push_ready) == '0)
  `CKB_ASSERT(a_rsp_order, (rsp_bypass & rsp_q_valid) == '0)
  `CKB_ASSERT(a_snp_valid_up, snp_valid_o |-> $past(up_i))
  `CKB_ASSERT(a_rsp_valid_up, rsp_valid_o |-> $past(up_i))
  `CKB_ASSERT(a_dato_valid_up, dato_valid_o |-> $past(up_i))
  `CKB_ASSERT(a_sink_not_up, sink_i |-> !up_i)
  // Room is given only for what the queues and credits can take
  `CKB_ASSERT(a_snp_reserved, snp_valid_i |-> snp_ready_o)
  `CKB_ASSERT(a_dato_reserved, (up_i && dato_valid_i) |-> dato_avail)
  `CKB_ASSERT(a_dato_rsv_free, (up_i && dato_rsv_i) |-> (dato_free_q != '0))
  `CKB_ASSERT(a_dato_free_range, dato_free_q <= CrdW'(CrdMax))
  `CKB_COVER(c_snp_room_low, up_i && !snp_room_o)
  `CKB_COVER(c_dato_room_low, up_i && !dato_room_o && (dato_free_q != '0))
  `CKB_COVER(c_snp_bypass, snp_bypass)
  `CKB_COVER(c_snp_queue_full, snp_count == SnpCntW'(SnpDepth))
  `CKB_COVER(c_rsp_both_wait, up_i && rsp_avail && (rsp_cand == '1))
  `CKB_COVER(c_dato_no_credit, up_i && dato_valid_i && !dato_avail)
  `CKB_COVER(c_sink, sink_i && (snp_valid_i || (rsp_valid_i != '0) || dato_valid_i))

endmodule
