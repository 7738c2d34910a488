// Agent port of the home node: one agent link, its queues, credits and checks.
module ckb_hn_port
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_port_pkg::*;
#(
    parameter int unsigned Agent = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // AGENT PINS
    input  logic                   agent_req_valid_i,
    input  logic [      FlitW-1:0] agent_req_flit_i,
    input  logic [  FlitBytes-1:0] agent_req_par_i,
    output logic [            1:0] agent_req_crd_o,
    input  logic                   agent_dati_valid_i,
    input  logic [    DatHdrW-1:0] agent_dati_hdr_i,
    input  logic [DatHdrBytes-1:0] agent_dati_hpar_i,
    input  logic [      HalfW-1:0] agent_dati_data_i,
    input  logic [  FlitBytes-1:0] agent_dati_dpar_i,
    output logic                   agent_dati_crd_o,
    input  logic                   agent_srsp_valid_i,
    input  logic [      FlitW-1:0] agent_srsp_flit_i,
    input  logic [  FlitBytes-1:0] agent_srsp_par_i,
    output logic                   agent_srsp_crd_o,
    output logic                   agent_snp_valid_o,
    output logic [      FlitW-1:0] agent_snp_flit_o,
    output logic [  FlitBytes-1:0] agent_snp_par_o,
    input  logic                   agent_snp_crd_i,
    output logic                   agent_rsp_valid_o,
    output logic [      FlitW-1:0] agent_rsp_flit_o,
    output logic [  FlitBytes-1:0] agent_rsp_par_o,
    input  logic                   agent_rsp_crd_i,
    output logic                   agent_dato_valid_o,
    output logic [    DatHdrW-1:0] agent_dato_hdr_o,
    output logic [DatHdrBytes-1:0] agent_dato_hpar_o,
    output logic [      HalfW-1:0] agent_dato_data_o,
    output logic [  FlitBytes-1:0] agent_dato_dpar_o,
    input  logic                   agent_dato_crd_i,
    input  logic                   agent_link_req_i,
    output logic                   agent_link_ack_o,

    // LINK CONTROL
    input  logic init_done_i,
    input  logic take_down_i,
    input  logic down_done_i,
    output logic up_o,
    output logic down_o,

    // INBOUND
    output logic                          acq_valid_o,
    output ckb_hn_req_t                   acq_o,
    input  logic                          acq_ready_i,
    output logic                          rel_valid_o,
    output ckb_hn_req_t                   rel_o,
    input  logic                          rel_ready_i,
    input  logic             [WrEntW-1:0] rel_entry_i,
    output logic                          wdata_valid_o,
    output ckb_hn_wbeat_t                 wdata_o,
    output logic                          lock_valid_o,
    output ckb_hn_lock_msg_t              lock_o,
    input  logic                          lock_ready_i,
    output logic                          srsp_valid_o,
    output ckb_hn_srsp_t                  srsp_o,

    // OUTBOUND
    input  logic                         snp_valid_i,
    input  ckb_hn_snp_t                  snp_i,
    output logic                         snp_ready_o,
    output logic                         snp_room_o,
    input  logic         [NumRspSrc-1:0] rsp_valid_i,
    input  ckb_hn_rsp_t  [NumRspSrc-1:0] rsp_i,
    output logic         [NumRspSrc-1:0] rsp_ready_o,
    output logic                         grant_sent_o,
    output logic                         rsp_stall_o,
    output logic                         rsp_wait_o,
    input  logic                         dato_valid_i,
    input  ckb_hn_beat_t                 dato_i,
    output logic                         dato_ready_o,
    input  logic                         dato_rsv_i,
    output logic                         dato_room_o,

    // SAFETY
    output ckb_hn_fault_t fault_o,
    input  ckb_hn_inj_t   inj_i,
    output logic          inj_fire_o
);

  localparam logic [AgentW-1:0] AgentId = AgentW'(Agent);

  // LINK
  logic up;
  logic live;
  logic sink;

  ckb_hn_port_link u_link (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_req_i (agent_link_req_i),
      .link_ack_o (agent_link_ack_o),
      .init_done_i(init_done_i),
      .take_down_i(take_down_i),
      .down_done_i(down_done_i),
      .up_o       (up),
      .live_o     (live),
      .down_o     (down_o),
      .sink_o     (sink)
  );

  assign up_o = up;

  // INJECTION
  // A flip acts once per arming. The port remembers that it fired until the arm is withdrawn,
  // so a late disarm cannot flip a second transfer.
  logic                inj_done_q;
  logic                inj_here;
  logic                inj_req;
  logic                inj_dati;
  logic                inj_srsp;
  logic                inj_snp;
  logic                inj_rsp;
  logic                inj_dato;
  logic                inj_dbuf;
  logic [ DatInjW-1:0] inj_onehot;
  logic [FlitInjW-1:0] flit_flip;
  logic [ DatInjW-1:0] dat_flip;
  logic                fire_req;
  logic                fire_dati;
  logic                fire_srsp;
  logic                fire_out;
  logic                fire_dbuf;
  logic                fire;
  logic                inj_fire_q;

  assign inj_here   = inj_i.armed && (inj_i.agent == AgentId) && !inj_done_q;
  assign inj_req    = inj_here && (inj_i.point == HINJ_REQ);
  assign inj_dati   = inj_here && (inj_i.point == HINJ_DATI);
  assign inj_srsp   = inj_here && (inj_i.point == HINJ_SRSP);
  assign inj_snp    = inj_here && (inj_i.point == HINJ_SNP);
  assign inj_rsp    = inj_here && (inj_i.point == HINJ_RSP);
  assign inj_dato   = inj_here && (inj_i.point == HINJ_DATO);
  assign inj_dbuf   = inj_here && (inj_i.point == HINJ_DBUF);
  assign inj_onehot = DatInjW'(1) << inj_i.bit_idx;
  assign flit_flip  = inj_onehot[FlitInjW-1:0];
  assign dat_flip   = dat_flip_order(inj_onehot);
  assign fire = fire_req || fire_dati || fire_srsp || fire_out || fire_dbuf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= 1'b0;
      inj_fire_q <= 1'b0;
    end else begin
      inj_done_q <= inj_i.armed && (inj_done_q || fire);
      inj_fire_q <= fire;
    end
  end

  assign inj_fire_o = inj_fire_q;

  // REQ IN
  logic              req_acq_valid;
  ckb_hn_port_acq_t  req_acq;
  logic              req_rel_valid;
  ckb_hn_port_rel_t  req_rel;
  logic              req_lock_valid;
  ckb_hn_port_lock_t req_lock;
  logic              acq_take;
  logic              rel_take;
  logic              lock_take;
  logic              req_hdr_err;
  logic              req_proto_err;

  ckb_hn_port_req u_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .up_i        (up),
      .live_i      (live),
      .req_valid_i (agent_req_valid_i),
      .req_flit_i  (agent_req_flit_i),
      .req_par_i   (agent_req_par_i),
      .req_crd_o   (agent_req_crd_o),
      .flip_i      (flit_flip),
      .inj_en_i    (inj_req),
      .inj_fire_o  (fire_req),
      .acq_valid_o (req_acq_valid),
      .acq_o       (req_acq),
      .acq_pop_i   (acq_take),
      .rel_valid_o (req_rel_valid),
      .rel_o       (req_rel),
      .rel_pop_i   (rel_take),
      .lock_valid_o(req_lock_valid),
      .lock_o      (req_lock),
      .lock_pop_i  (lock_take),
      .hdr_err_o   (req_hdr_err),
      .proto_err_o (req_proto_err)
  );

  // DAT IN
  logic wl_take;
  logic pair_ready;
  logic pair_err;
  logic dati_hdr_err;
  logic dati_data_err;
  logic dati_proto_err;
  logic buf_err;

  ckb_hn_port_dat u_dat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .up_i          (up),
      .live_i        (live),
      .dati_valid_i  (agent_dati_valid_i),
      .dati_hdr_i    (agent_dati_hdr_i),
      .dati_hpar_i   (agent_dati_hpar_i),
      .dati_data_i   (agent_dati_data_i),
      .dati_dpar_i   (agent_dati_dpar_i),
      .dati_crd_o    (agent_dati_crd_o),
      .flip_i        (dat_flip),
      .inj_en_i      (inj_dati),
      .inj_fire_o    (fire_dati),
      .buf_flip_i    (inj_onehot[BeatW-1:0]),
      .buf_inj_en_i  (inj_dbuf),
      .buf_inj_fire_o(fire_dbuf),
      .take_i        (wl_take),
      .entry_i       (rel_entry_i),
      .pair_ready_o  (pair_ready),
      .pair_err_o    (pair_err),
      .wdata_valid_o (wdata_valid_o),
      .wdata_o       (wdata_o),
      .hdr_err_o     (dati_hdr_err),
      .data_err_o    (dati_data_err),
      .proto_err_o   (dati_proto_err),
      .buf_err_o     (buf_err)
  );

  // QUEUE HEADS TO THE SCHEDULER
  assign acq_valid_o  = up && req_acq_valid;
  assign rel_valid_o  = up && req_rel_valid && (!req_rel.wr_line || pair_ready);
  assign lock_valid_o = up && req_lock_valid;
  assign acq_take     = acq_valid_o && acq_ready_i;
  assign rel_take     = rel_valid_o && rel_ready_i;
  assign lock_take    = lock_valid_o && lock_ready_i;
  assign wl_take      = rel_take && req_rel.wr_line;

  always_comb begin
    acq_o          = '0;
    acq_o.agent    = AgentId;
    acq_o.kind     = req_acq.kind;
    acq_o.txn      = req_acq.txn;
    acq_o.laddr    = req_acq.laddr;
    acq_o.apar     = req_acq.apar;

    rel_o          = '0;
    rel_o.agent    = AgentId;
    rel_o.kind     = req_rel.wr_line ? KIND_WR_LINE : KIND_RELEASE;
    rel_o.txn      = req_rel.txn;
    rel_o.laddr    = req_rel.laddr;
    rel_o.apar     = req_rel.apar;
    rel_o.mask     = req_rel.mask;
    rel_o.ordered  = req_rel.ordered;
    rel_o.domain   = req_rel.domain;
    rel_o.seq      = req_rel.seq;
    rel_o.data_err = req_rel.wr_line && pair_err;

    lock_o         = '0;
    lock_o.agent   = AgentId;
    lock_o.unlock  = req_lock.unlock;
    lock_o.txn     = req_lock.txn;
    lock_o.laddr   = req_lock.laddr;
  end

  // SRSP IN
  // A snoop response is applied as soon as it is checked, so its credit goes back with the check.
  // A response with a header parity error returns none, because the link goes down.
  logic                      srsp_arrive;
  logic                      srsp_drop;
  logic                      srsp_take;
  logic                      srsp_free;
  logic                      srsp_nocrd_q;
  logic                      srsp_chk_valid;
  logic                      srsp_hdr_err;
  logic                      srsp_ok;
  logic                      srsp_bad_op;
  // Every SRSP byte is header, so the data check and the checked parity stay unused, and the
  // fields a snoop response does not carry end at the check.
  // verilator lint_off UNUSEDSIGNAL
  ckb_flit_t                 srsp_chk_flit;
  logic      [FlitBytes-1:0] srsp_chk_par;
  logic                      srsp_data_err;
  // verilator lint_on UNUSEDSIGNAL

  ckb_hn_port_rx #(
      .Bytes  (FlitBytes),
      .HdrMask('1)
  ) u_srsp_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (agent_srsp_valid_i),
      .data_i    (agent_srsp_flit_i),
      .par_i     (agent_srsp_par_i),
      .accept_i  (up),
      .up_i      (up),
      .flip_i    (inj_srsp ? flit_flip : '0),
      .arrive_o  (srsp_arrive),
      // verilator lint_off PINCONNECTEMPTY
      .pin_data_o(),
      // verilator lint_on PINCONNECTEMPTY
      .take_i    (srsp_take),
      .valid_o   (srsp_chk_valid),
      .data_o    (srsp_chk_flit),
      .par_o     (srsp_chk_par),
      .hdr_err_o (srsp_hdr_err),
      .data_err_o(srsp_data_err)
  );

  assign srsp_take = srsp_arrive && !srsp_drop;
  assign srsp_free = srsp_chk_valid && up && !srsp_hdr_err;
  assign fire_srsp = inj_srsp && srsp_take;

  ckb_hn_port_crd_in #(
      .Depth(SrspCrd),
      .FreeW(1)
  ) u_srsp_crd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .up_i    (up),
      .live_i  (live),
      .arrive_i(srsp_arrive),
      .drop_o  (srsp_drop),
      .free_i  (srsp_free),
      .crd_o   (agent_srsp_crd_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_nocrd_q <= 1'b0;
    end else begin
      srsp_nocrd_q <= srsp_arrive && srsp_drop;
    end
  end

  assign srsp_bad_op  = (srsp_chk_flit.op != OP_SNP_RSP);
  assign srsp_ok      = srsp_chk_valid && up && !srsp_hdr_err && !srsp_bad_op;

  assign srsp_valid_o = srsp_ok;

  always_comb begin
    srsp_o         = '0;
    srsp_o.agent   = AgentId;
    srsp_o.pending = srsp_chk_flit.pending;
    srsp_o.tag     = srsp_chk_flit.txn;
    srsp_o.laddr   = srsp_chk_flit.addr[AddrW-1:LineOffW];
  end

  // OUTBOUND
  logic out_overflow;
  logic out_egress_err;

  ckb_hn_port_out u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .up_i         (up),
      .live_i       (live),
      .sink_i       (sink),
      .snp_valid_o  (agent_snp_valid_o),
      .snp_flit_o   (agent_snp_flit_o),
      .snp_par_o    (agent_snp_par_o),
      .snp_crd_i    (agent_snp_crd_i),
      .rsp_valid_o  (agent_rsp_valid_o),
      .rsp_flit_o   (agent_rsp_flit_o),
      .rsp_par_o    (agent_rsp_par_o),
      .rsp_crd_i    (agent_rsp_crd_i),
      .dato_valid_o (agent_dato_valid_o),
      .dato_hdr_o   (agent_dato_hdr_o),
      .dato_hpar_o  (agent_dato_hpar_o),
      .dato_data_o  (agent_dato_data_o),
      .dato_dpar_o  (agent_dato_dpar_o),
      .dato_crd_i   (agent_dato_crd_i),
      .snp_valid_i  (snp_valid_i),
      .snp_i        (snp_i),
      .snp_ready_o  (snp_ready_o),
      .snp_room_o   (snp_room_o),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .rsp_ready_o  (rsp_ready_o),
      .grant_sent_o (grant_sent_o),
      .rsp_stall_o  (rsp_stall_o),
      .rsp_wait_o   (rsp_wait_o),
      .dato_valid_i (dato_valid_i),
      .dato_i       (dato_i),
      .dato_ready_o (dato_ready_o),
      .dato_rsv_i   (dato_rsv_i),
      .dato_room_o  (dato_room_o),
      .flit_flip_i  (flit_flip),
      .dat_flip_i   (dat_flip),
      .snp_inj_en_i (inj_snp),
      .rsp_inj_en_i (inj_rsp),
      .dato_inj_en_i(inj_dato),
      .inj_fire_o   (fire_out),
      .overflow_o   (out_overflow),
      .egress_err_o (out_egress_err)
  );

  // FAULTS
  logic [NumPortFaults-1:0] fault_events;

  always_comb begin
    fault_events = '0;
    fault_events[PFS_REQ_HDR] = req_hdr_err;
    fault_events[PFS_SRSP_HDR] = srsp_chk_valid && up && srsp_hdr_err;
    fault_events[PFS_DATI_HDR] = dati_hdr_err;
    fault_events[PFS_DATI_DAT] = dati_data_err;
    fault_events[PFS_PROTOCOL] = req_proto_err || dati_proto_err || srsp_nocrd_q ||
        (srsp_chk_valid && up && !srsp_hdr_err && srsp_bad_op) || out_overflow;
    fault_events[PFS_BUFFER] = buf_err;
    fault_events[PFS_EGRESS] = out_egress_err;
  end

  ckb_hn_port_fault #(
      .Agent(Agent)
  ) u_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(fault_events),
      .fault_o(fault_o)
  );

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_agent_in_range, Agent < MaxAgents)
  `CKB_ASSERT(a_valid_needs_up, (acq_valid_o || rel_valid_o || lock_valid_o || srsp_valid_o) |-> up)
  `CKB_ASSERT(a_down_not_up, !(down_o && up))
  `CKB_ASSERT(a_no_pins_when_down,
              down_o |=> !(agent_req_crd_o != '0) && !agent_dati_crd_o && !agent_srsp_crd_o)
  `CKB_ASSERT(a_inj_fire_once, inj_fire_q |-> !fire)
  `CKB_ASSERT(a_wdata_after_take, wdata_valid_o && !wdata_o.beat |-> $past(wl_take, 2))
  `CKB_ASSERT(a_rel_wl_complete, (rel_valid_o && req_rel.wr_line) |-> pair_ready)
  `CKB_COVER(c_both_classes, acq_take && rel_take)
  `CKB_COVER(c_wl_data_err, wl_take && pair_err)
  `CKB_COVER(c_wl_waits_for_data, up && req_rel_valid && req_rel.wr_line && !pair_ready)
  `CKB_COVER(c_fault, fault_o.valid)
  `CKB_COVER(c_inj_fire, inj_fire_q)

  // Handshakes hold only while the link is up, because a drop empties every queue.
  `CKB_ASSERT_HANDSHAKE(a_acq_hs, acq_valid_o, acq_ready_i, acq_o, clk_i, (rst_ni && up))
  `CKB_ASSERT_HANDSHAKE(a_rel_hs, rel_valid_o, rel_ready_i, rel_o, clk_i, (rst_ni && up))
  `CKB_ASSERT_HANDSHAKE(a_lock_hs, lock_valid_o, lock_ready_i, lock_o, clk_i, (rst_ni && up))
  // verilator lint_on SYNCASYNCNET

endmodule
