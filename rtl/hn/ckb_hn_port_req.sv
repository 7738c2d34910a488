// REQ channel of one agent port: credits, checks, decode and the acquire, release and lock queues.
module ckb_hn_port_req
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic up_i,
    input logic live_i,

    // PINS
    input  logic                 req_valid_i,
    input  logic [    FlitW-1:0] req_flit_i,
    input  logic [FlitBytes-1:0] req_par_i,
    output logic [          1:0] req_crd_o,

    // INJECTION
    input  logic [FlitInjW-1:0] flip_i,
    input  logic                inj_en_i,
    output logic                inj_fire_o,

    // QUEUE HEADS
    output logic              acq_valid_o,
    output ckb_hn_port_acq_t  acq_o,
    input  logic              acq_pop_i,
    output logic              rel_valid_o,
    output ckb_hn_port_rel_t  rel_o,
    input  logic              rel_pop_i,
    output logic              lock_valid_o,
    output ckb_hn_port_lock_t lock_o,
    input  logic              lock_pop_i,

    // FAULT EVENTS
    output logic hdr_err_o,
    output logic proto_err_o
);

  localparam int unsigned ClassAcq = 0;
  localparam int unsigned ClassRel = 1;

  // PIN STAGE
  logic                      arrive;
  // Only the class bit is read before the check.
  // verilator lint_off UNUSEDSIGNAL
  ckb_flit_t                 pin_flit;
  // verilator lint_on UNUSEDSIGNAL
  logic      [          1:0] class_arrive;
  logic      [          1:0] class_drop;
  logic                      take;
  logic                      nocrd_q;

  // CHECK STAGE
  logic                      chk_valid;
  logic                      chk_hdr_err;
  // Reserved bytes and the parity of bytes other than the address end at the check. Every REQ
  // byte is header, so no byte reaches the data check.
  // verilator lint_off UNUSEDSIGNAL
  ckb_flit_t                 chk_flit;
  logic      [FlitBytes-1:0] chk_par;
  logic                      chk_data_err;
  // verilator lint_on UNUSEDSIGNAL

  ckb_hn_port_rx #(
      .Bytes  (FlitBytes),
      .HdrMask('1)
  ) u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (req_valid_i),
      .data_i    (req_flit_i),
      .par_i     (req_par_i),
      .accept_i  (up_i),
      .up_i      (up_i),
      .flip_i    (inj_en_i ? flip_i : '0),
      .arrive_o  (arrive),
      .pin_data_o(pin_flit),
      .take_i    (take),
      .valid_o   (chk_valid),
      .data_o    (chk_flit),
      .par_o     (chk_par),
      .hdr_err_o (chk_hdr_err),
      .data_err_o(chk_data_err)
  );

  // The class bit picks the pool before the parity check. A flit whose class bit is wrong is
  // dropped at the check and its credit goes back to the pool it was counted in. A flit with a
  // header parity error returns no credit, because its class bit may be the flipped one and the
  // link goes down, which grants every credit afresh.
  assign class_arrive[ClassAcq] = arrive && !pin_flit.rel_class;
  assign class_arrive[ClassRel] = arrive && pin_flit.rel_class;
  assign take = arrive && (class_drop == '0);
  assign inj_fire_o = inj_en_i && take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nocrd_q <= 1'b0;
    end else begin
      nocrd_q <= (class_drop != '0);
    end
  end

  // DECODE
  logic chk_ok;
  logic bad_op;
  logic is_lock;
  logic acq_push;
  logic rel_push;
  logic lock_push;
  logic chk_drop;
  ckb_hn_kind_e kind;
  logic want_rel;

  always_comb begin
    kind     = KIND_RD_ONCE;
    is_lock  = 1'b0;
    want_rel = 1'b0;
    bad_op   = 1'b0;
    unique case (chk_flit.op)
      OP_RD_ONCE:   kind = KIND_RD_ONCE;
      OP_GET_OWN:   kind = KIND_GET_OWN;
      OP_RD_SHARED: kind = KIND_RD_SHARED;
      OP_RD_UNIQUE: kind = KIND_RD_UNIQUE;
      OP_WR_LINE: begin
        kind     = KIND_WR_LINE;
        want_rel = 1'b1;
      end
      OP_RELEASE: begin
        kind     = KIND_RELEASE;
        want_rel = 1'b1;
      end
      OP_LOCK:      is_lock = 1'b1;
      OP_UNLOCK: begin
        is_lock  = 1'b1;
        want_rel = 1'b1;
      end
      default:      bad_op = 1'b1;
    endcase
  end

  assign chk_ok = chk_valid && up_i && !chk_hdr_err && !bad_op && (chk_flit.rel_class == want_rel);
  assign chk_drop = chk_valid && up_i && !chk_ok;
  assign acq_push = chk_ok && !is_lock && !want_rel;
  assign rel_push = chk_ok && !is_lock && want_rel;
  assign lock_push = chk_ok && is_lock;

  assign hdr_err_o = chk_valid && up_i && chk_hdr_err;
  assign proto_err_o = nocrd_q || (chk_drop && !chk_hdr_err);

  // QUEUES
  ckb_hn_port_acq_t  acq_entry;
  ckb_hn_port_rel_t  rel_entry;
  ckb_hn_port_lock_t lock_entry;

  always_comb begin
    acq_entry.kind    = kind;
    acq_entry.txn     = chk_flit.txn;
    acq_entry.laddr   = chk_flit.addr[AddrW-1:LineOffW];
    acq_entry.apar    = chk_par[FlitAddrByte+:AddrBytes];

    rel_entry.wr_line = (chk_flit.op == OP_WR_LINE);
    rel_entry.txn     = chk_flit.txn;
    rel_entry.laddr   = chk_flit.addr[AddrW-1:LineOffW];
    rel_entry.apar    = chk_par[FlitAddrByte+:AddrBytes];
    rel_entry.mask    = chk_flit.mask;
    rel_entry.ordered = chk_flit.ordered;
    rel_entry.domain  = chk_flit.domain;
    rel_entry.seq     = chk_flit.seq;

    lock_entry.unlock = (chk_flit.op == OP_UNLOCK);
    lock_entry.txn    = chk_flit.txn;
    lock_entry.laddr  = chk_flit.addr[AddrW-1:LineOffW];
  end

  // Queue room follows from the credits: each queue holds every credit of its classes.
  ckb_hn_port_queue #(
      .Width($bits(ckb_hn_port_acq_t)),
      .Depth(AcqDepth)
  ) u_acq_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!up_i),
      .push_i      (acq_push),
      .push_data_i (acq_entry),
      .head_valid_o(acq_valid_o),
      .head_o      (acq_o),
      .pop_i       (acq_pop_i)
  );

  ckb_hn_port_queue #(
      .Width($bits(ckb_hn_port_rel_t)),
      .Depth(RelDepth)
  ) u_rel_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!up_i),
      .push_i      (rel_push),
      .push_data_i (rel_entry),
      .head_valid_o(rel_valid_o),
      .head_o      (rel_o),
      .pop_i       (rel_pop_i)
  );

  ckb_hn_port_queue #(
      .Width($bits(ckb_hn_port_lock_t)),
      .Depth(LockDepth)
  ) u_lock_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!up_i),
      .push_i      (lock_push),
      .push_data_i (lock_entry),
      .head_valid_o(lock_valid_o),
      .head_o      (lock_o),
      .pop_i       (lock_pop_i)
  );

  // CREDITS
  // Frees are registered before they count, to keep the schedulers' ready off the counters.
  logic [1:0] acq_free_d, acq_free_q;
  logic [1:0] rel_free_d, rel_free_q;

  always_comb begin
    acq_free_d = 2'(acq_pop_i) + 2'(lock_pop_i && !lock_o.unlock) +
        2'(chk_drop && !chk_hdr_err && !chk_flit.rel_class);
    rel_free_d = 2'(rel_pop_i) + 2'(lock_pop_i && lock_o.unlock) +
        2'(chk_drop && !chk_hdr_err && chk_flit.rel_class);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_free_q <= '0;
      rel_free_q <= '0;
    end else begin
      acq_free_q <= acq_free_d;
      rel_free_q <= rel_free_d;
    end
  end

  ckb_hn_port_crd_in #(
      .Depth(ReqAcqCrd),
      .FreeW(2)
  ) u_acq_crd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .up_i    (up_i),
      .live_i  (live_i),
      .arrive_i(class_arrive[ClassAcq]),
      .drop_o  (class_drop[ClassAcq]),
      .free_i  (acq_free_q),
      .crd_o   (req_crd_o[ClassAcq])
  );

  ckb_hn_port_crd_in #(
      .Depth(ReqRelCrd),
      .FreeW(2)
  ) u_rel_crd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .up_i    (up_i),
      .live_i  (live_i),
      .arrive_i(class_arrive[ClassRel]),
      .drop_o  (class_drop[ClassRel]),
      .free_i  (rel_free_q),
      .crd_o   (req_crd_o[ClassRel])
  );

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_one_queue, $onehot0({acq_push, rel_push, lock_push}))
  `CKB_ASSERT(a_pop_up, (acq_pop_i || rel_pop_i || lock_pop_i) |-> up_i)
  `CKB_COVER(c_bad_op, chk_valid && up_i && !chk_hdr_err && bad_op)
  `CKB_COVER(c_wrong_class,
             chk_valid && up_i && !chk_hdr_err && !bad_op && (chk_flit.rel_class != want_rel))
  `CKB_COVER(c_no_credit, nocrd_q)
  `CKB_COVER(c_lock_and_pop, lock_push && lock_pop_i)

endmodule
