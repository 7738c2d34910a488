// Fabric port: link bring-up, credits, REQ class priority, header parity and inbound checks.
module ckb_fab
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REQ OUT
    output logic                 fab_req_valid_o,
    output logic [    FlitW-1:0] fab_req_flit_o,
    output logic [FlitBytes-1:0] fab_req_par_o,
    input  logic [          1:0] fab_req_crd_i,    // bit 0 acquire class, bit 1 release class

    // DAT OUT
    output logic                   fab_dato_valid_o,
    output logic [    DatHdrW-1:0] fab_dato_hdr_o,
    output logic [DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic [      HalfW-1:0] fab_dato_data_o,
    output logic [  HalfBytes-1:0] fab_dato_dpar_o,
    input  logic                   fab_dato_crd_i,

    // SRSP OUT
    output logic                 fab_srsp_valid_o,
    output logic [    FlitW-1:0] fab_srsp_flit_o,
    output logic [FlitBytes-1:0] fab_srsp_par_o,
    input  logic                 fab_srsp_crd_i,

    // SNP IN
    input  logic                 fab_snp_valid_i,
    input  logic [    FlitW-1:0] fab_snp_flit_i,
    input  logic [FlitBytes-1:0] fab_snp_par_i,
    output logic                 fab_snp_crd_o,

    // RSP IN
    input  logic                 fab_rsp_valid_i,
    input  logic [    FlitW-1:0] fab_rsp_flit_i,
    input  logic [FlitBytes-1:0] fab_rsp_par_i,
    output logic                 fab_rsp_crd_o,

    // DAT IN
    input  logic                   fab_dati_valid_i,
    input  logic [    DatHdrW-1:0] fab_dati_hdr_i,
    input  logic [DatHdrBytes-1:0] fab_dati_hpar_i,
    input  logic [      HalfW-1:0] fab_dati_data_i,
    input  logic [  HalfBytes-1:0] fab_dati_dpar_i,
    output logic                   fab_dati_crd_o,

    // LINK
    output logic fab_link_req_o,
    input  logic fab_link_ack_i,
    input  logic link_en_i,       // low takes the link down
    output logic link_up_o,

    // ENGINE SIDE, OUTBOUND
    input  logic                         wr_acq_valid_i,
    output logic                         wr_acq_ready_o,
    input  ckb_flit_t                    wr_acq_flit_i,
    input  logic         [AddrBytes-1:0] wr_acq_apar_i,
    input  logic                         rd_acq_valid_i,
    output logic                         rd_acq_ready_o,
    input  ckb_flit_t                    rd_acq_flit_i,
    input  logic         [AddrBytes-1:0] rd_acq_apar_i,
    input  logic                         rel_valid_i,
    output logic                         rel_ready_o,
    input  ckb_flit_t                    rel_flit_i,
    input  logic         [AddrBytes-1:0] rel_apar_i,
    input  logic                         dato_valid_i,
    output logic                         dato_ready_o,
    input  ckb_dat_hdr_t                 dato_hdr_i,
    input  logic         [    HalfW-1:0] dato_data_i,
    input  logic         [HalfBytes-1:0] dato_par_i,
    input  logic                         srsp_valid_i,
    output logic                         srsp_ready_o,
    input  ckb_flit_t                    srsp_flit_i,
    output logic         [     CrdW-1:0] rel_crd_o,
    output logic         [     CrdW-1:0] dat_crd_o,

    // ENGINE SIDE, INBOUND
    output logic                         rsp_valid_o,
    output ckb_flit_t                    rsp_flit_o,
    output logic                         snp_valid_o,
    input  logic                         snp_ready_i,
    output ckb_flit_t                    snp_flit_o,
    output logic                         dati_valid_o,
    output ckb_dat_hdr_t                 dati_hdr_o,
    output logic         [    HalfW-1:0] dati_data_o,
    output logic         [HalfBytes-1:0] dati_par_o,
    output logic                         dati_perr_o,

    // SAFETY
    output ckb_fault_t [5:0] fault_o,
    input  ckb_inj_t         inj_i,
    output logic             inj_fire_o,
    output ckb_obs_t         obs_wrline_o,  // write-line sent
    output ckb_obs_t         obs_wack_o     // write-ack taken
);

  // INBOUND BUFFERS
  // RSP and DAT in entries are credits only. The engines take a flit every cycle, so nothing
  // waits past the check stage and no storage is needed behind it.
  localparam int unsigned SnpDepth = 8;
  localparam int unsigned RspDepth = 16;
  localparam int unsigned DatiDepth = 16;  // beats
  localparam int unsigned DatBytes = HalfBytes + DatHdrBytes;
  localparam logic [DatBytes-1:0] DatHdrMask = {{DatHdrBytes{1'b1}}, {HalfBytes{1'b0}}};

  // LINK
  logic link_ok;
  logic crd_en;
  logic link_lost;

  ckb_fab_link u_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .link_req_o(fab_link_req_o),
      .link_ack_i(fab_link_ack_i),
      .link_en_i (link_en_i),
      .link_ok_o (link_ok),
      .crd_en_o  (crd_en),
      .link_up_o (link_up_o),
      .lost_o    (link_lost)
  );

  // INJECTION POINTS
  logic inj_req;
  logic inj_dato;
  logic inj_srsp;
  logic inj_snp;
  logic inj_rsp;
  logic inj_dati;
  logic fire_snp;
  logic fire_rsp;
  logic fire_dati;

  assign inj_req  = inj_i.armed && (inj_i.point == INJ_REQ);
  assign inj_dato = inj_i.armed && (inj_i.point == INJ_DATO);
  assign inj_srsp = inj_i.armed && (inj_i.point == INJ_SRSP);
  assign inj_snp  = inj_i.armed && (inj_i.point == INJ_SNP);
  assign inj_rsp  = inj_i.armed && (inj_i.point == INJ_RSP);
  assign inj_dati = inj_i.armed && (inj_i.point == INJ_DATI);

  // A DAT bit index counts data, data parity, header, then header parity. The DAT registers hold
  // header bytes after data bytes, so the index is moved to their order.
  logic [8:0] dat_inj_bit;

  always_comb begin
    dat_inj_bit = inj_i.bit_idx;
    if ((inj_i.bit_idx >= 9'(HalfW)) && (inj_i.bit_idx < 9'(HalfW + HalfBytes))) begin
      dat_inj_bit = inj_i.bit_idx + 9'(DatHdrW);
    end else if ((inj_i.bit_idx >= 9'(HalfW + HalfBytes)) &&
                 (inj_i.bit_idx < 9'(HalfW + HalfBytes + DatHdrW))) begin
      dat_inj_bit = inj_i.bit_idx - 9'(HalfBytes);
    end
  end

  // OUTBOUND CREDIT POOLS
  logic [CrdW-1:0] acq_crd;
  logic [CrdW-1:0] rel_crd;
  logic [CrdW-1:0] dat_crd;
  logic [CrdW-1:0] srsp_crd;
  logic            acq_avail;
  logic            rel_avail;
  logic            dat_avail;
  logic            srsp_avail;
  logic            acq_over;
  logic            rel_over;
  logic            dat_over;
  logic            srsp_over;
  logic            acq_sent;
  logic            rel_sent;
  logic            dato_send;
  logic            srsp_send;

  ckb_fab_crd u_crd_acq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (crd_en),
      .crd_i     (fab_req_crd_i[0]),
      .take_i    (acq_sent),
      .count_o   (acq_crd),
      .avail_o   (acq_avail),
      .overflow_o(acq_over)
  );

  ckb_fab_crd u_crd_rel (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (crd_en),
      .crd_i     (fab_req_crd_i[1]),
      .take_i    (rel_sent),
      .count_o   (rel_crd),
      .avail_o   (rel_avail),
      .overflow_o(rel_over)
  );

  ckb_fab_crd u_crd_dat (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (crd_en),
      .crd_i     (fab_dato_crd_i),
      .take_i    (dato_send),
      .count_o   (dat_crd),
      .avail_o   (dat_avail),
      .overflow_o(dat_over)
  );

  ckb_fab_crd u_crd_srsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (crd_en),
      .crd_i     (fab_srsp_crd_i),
      .take_i    (srsp_send),
      .count_o   (srsp_crd),
      .avail_o   (srsp_avail),
      .overflow_o(srsp_over)
  );

  assign rel_crd_o = rel_crd;
  assign dat_crd_o = dat_crd;

  // REQ OUT
  logic                      req_send;
  ckb_flit_t                 req_sel_flit;
  logic      [FlitBytes-1:0] req_sel_par;
  logic      [FlitBytes-1:0] req_perr;
  logic      [     TxnW-1:0] req_chk_txn_q;

  ckb_fab_req u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_ok_i     (link_ok),
      .acq_crd_ok_i  (acq_avail),
      .rel_crd_ok_i  (rel_avail),
      .wr_acq_valid_i(wr_acq_valid_i),
      .wr_acq_ready_o(wr_acq_ready_o),
      .wr_acq_flit_i (wr_acq_flit_i),
      .wr_acq_apar_i (wr_acq_apar_i),
      .rd_acq_valid_i(rd_acq_valid_i),
      .rd_acq_ready_o(rd_acq_ready_o),
      .rd_acq_flit_i (rd_acq_flit_i),
      .rd_acq_apar_i (rd_acq_apar_i),
      .rel_valid_i   (rel_valid_i),
      .rel_ready_o   (rel_ready_o),
      .rel_flit_i    (rel_flit_i),
      .rel_apar_i    (rel_apar_i),
      .send_o        (req_send),
      .acq_sent_o    (acq_sent),
      .rel_sent_o    (rel_sent),
      .flit_o        (req_sel_flit),
      .par_o         (req_sel_par),
      .obs_wrline_o  (obs_wrline_o)
  );

  ckb_fab_tx #(
      .Bytes(FlitBytes)
  ) u_req_tx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (req_send),
      .data_i   (req_sel_flit),
      .par_i    (req_sel_par),
      .inj_en_i (inj_req),
      .inj_bit_i(inj_i.bit_idx),
      .valid_o  (fab_req_valid_o),
      .data_o   (fab_req_flit_o),
      .par_o    (fab_req_par_o),
      .perr_o   (req_perr)
  );

  // DAT OUT
  logic [ 8*DatBytes-1:0] dato_tx_data;
  logic [   DatBytes-1:0] dato_tx_par;
  logic [   DatBytes-1:0] dato_perr;
  logic [DatHdrBytes-1:0] dato_hpar;
  logic [       TxnW-1:0] dato_chk_txn_q;

  assign dato_send    = link_ok && dat_avail && dato_valid_i;
  assign dato_ready_o = link_ok && dat_avail;

  always_comb begin
    for (int unsigned i = 0; i < DatHdrBytes; i++) begin
      dato_hpar[i] = odd_par8(dato_hdr_i[8*i+:8]);
    end
  end

  ckb_fab_tx #(
      .Bytes(DatBytes)
  ) u_dato_tx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (dato_send),
      .data_i   ({dato_hdr_i, dato_data_i}),
      .par_i    ({dato_hpar, dato_par_i}),
      .inj_en_i (inj_dato),
      .inj_bit_i(dat_inj_bit),
      .valid_o  (fab_dato_valid_o),
      .data_o   (dato_tx_data),
      .par_o    (dato_tx_par),
      .perr_o   (dato_perr)
  );

  assign fab_dato_data_o = dato_tx_data[HalfW-1:0];
  assign fab_dato_hdr_o  = dato_tx_data[HalfW+:DatHdrW];
  assign fab_dato_dpar_o = dato_tx_par[HalfBytes-1:0];
  assign fab_dato_hpar_o = dato_tx_par[HalfBytes+:DatHdrBytes];

  // SRSP OUT
  logic                      srsp_tx_valid;
  ckb_flit_t                 srsp_tx_flit;
  logic      [FlitBytes-1:0] srsp_perr;
  logic      [     TxnW-1:0] srsp_chk_txn_q;

  assign srsp_send    = link_ok && srsp_avail && srsp_valid_i;
  assign srsp_ready_o = link_ok && srsp_avail;
  assign srsp_tx_valid = srsp_send;
  assign srsp_tx_flit  = srsp_flit_i;

  ckb_fab_tx #(
      .Bytes(FlitBytes)
  ) u_srsp_tx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (srsp_tx_valid),
      .data_i   (srsp_tx_flit),
      .par_i    (odd_par_flit(srsp_tx_flit)),
      .inj_en_i (inj_srsp),
      .inj_bit_i(inj_i.bit_idx),
      .valid_o  (fab_srsp_valid_o),
      .data_o   (fab_srsp_flit_o),
      .par_o    (fab_srsp_par_o),
      .perr_o   (srsp_perr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_chk_txn_q  <= '0;
      dato_chk_txn_q <= '0;
      srsp_chk_txn_q <= '0;
    end else begin
      req_chk_txn_q  <= fab_req_flit_o[8+:TxnW];
      dato_chk_txn_q <= fab_dato_hdr_o[TxnW-1:0];
      srsp_chk_txn_q <= fab_srsp_flit_o[8+:TxnW];
    end
  end

  // SNP IN
  logic                               snp_arrive;
  logic                               snp_drop;
  logic                               snp_chk_valid;
  ckb_flit_t                          snp_chk_flit;
  logic                               snp_hdr_err;
  // Every SNP byte is header, so the data check and the checked parity stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         FlitBytes-1:0] snp_chk_par;
  logic                               snp_data_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               snp_new;
  logic                               snp_bypass;
  logic                               snp_push;
  logic                               snp_push_ready;
  logic                               snp_pop_valid;
  ckb_flit_t                          snp_head;
  logic                               snp_pop;
  logic      [                   1:0] snp_free;
  logic      [$clog2(SnpDepth+1)-1:0] snp_count;

  ckb_fab_rx #(
      .Bytes  (FlitBytes),
      .HdrMask('1)
  ) u_snp_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (fab_snp_valid_i),
      .data_i    (fab_snp_flit_i),
      .par_i     (fab_snp_par_i),
      .accept_i  (link_ok),
      .arrive_o  (snp_arrive),
      .drop_i    (snp_drop),
      .inj_en_i  (inj_snp),
      .inj_bit_i (inj_i.bit_idx),
      .inj_fire_o(fire_snp),
      .valid_o   (snp_chk_valid),
      .data_o    (snp_chk_flit),
      .par_o     (snp_chk_par),
      .hdr_err_o (snp_hdr_err),
      .data_err_o(snp_data_err)
  );

  // A checked snoop goes straight to the engine when the buffer is empty, to keep the snoop
  // response within its cycle budget. It is buffered only if the engine does not take it. Snoops
  // are dropped once the link is down, because their answers would go out on the next link.
  assign snp_new    = snp_chk_valid && !snp_hdr_err && link_ok;
  assign snp_bypass = snp_new && !snp_pop_valid && snp_ready_i;
  assign snp_push   = snp_new && !snp_bypass;

  ckb_fifo #(
      .Width($bits(ckb_flit_t)),
      .Depth(SnpDepth)
  ) u_snp_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!link_ok),
      .push_valid_i(snp_push),
      .push_ready_o(snp_push_ready),
      .push_data_i (snp_chk_flit),
      .pop_valid_o (snp_pop_valid),
      .pop_ready_i (snp_ready_i),
      .pop_data_o  (snp_head),
      .count_o     (snp_count)
  );

  assign snp_valid_o = (snp_pop_valid || snp_new) && link_ok;
  assign snp_flit_o  = snp_pop_valid ? snp_head : snp_chk_flit;
  assign snp_pop     = snp_pop_valid && link_ok && snp_ready_i;
  assign snp_free    = 2'(snp_pop) + 2'(snp_bypass) + 2'(snp_chk_valid && snp_hdr_err);

  ckb_fab_rx_crd #(
      .Depth(SnpDepth)
  ) u_snp_crd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_ok_i(link_ok),
      .arrive_i (snp_arrive),
      .drop_o   (snp_drop),
      .free_i   (snp_free),
      .crd_o    (fab_snp_crd_o)
  );

  // RSP IN
  logic                      rsp_arrive;
  logic                      rsp_drop;
  logic                      rsp_chk_valid;
  ckb_flit_t                 rsp_chk_flit;
  logic                      rsp_hdr_err;
  // Every RSP byte is header, so the data check and the checked parity stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [FlitBytes-1:0] rsp_chk_par;
  logic                      rsp_data_err;
  /* verilator lint_on UNUSEDSIGNAL */

  ckb_fab_rx #(
      .Bytes  (FlitBytes),
      .HdrMask('1)
  ) u_rsp_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (fab_rsp_valid_i),
      .data_i    (fab_rsp_flit_i),
      .par_i     (fab_rsp_par_i),
      .accept_i  (link_ok),
      .arrive_o  (rsp_arrive),
      .drop_i    (rsp_drop),
      .inj_en_i  (inj_rsp),
      .inj_bit_i (inj_i.bit_idx),
      .inj_fire_o(fire_rsp),
      .valid_o   (rsp_chk_valid),
      .data_o    (rsp_chk_flit),
      .par_o     (rsp_chk_par),
      .hdr_err_o (rsp_hdr_err),
      .data_err_o(rsp_data_err)
  );

  // The engines take a response every cycle, so the credit returns as the flit leaves the check.
  // A flit taken in the last cycle of the link is passed on, because the fabric sent it while the
  // link was up.
  assign rsp_valid_o = rsp_chk_valid && !rsp_hdr_err;
  assign rsp_flit_o  = rsp_chk_flit;

  ckb_fab_rx_crd #(
      .Depth(RspDepth)
  ) u_rsp_crd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_ok_i(link_ok),
      .arrive_i (rsp_arrive),
      .drop_o   (rsp_drop),
      .free_i   ({1'b0, rsp_chk_valid}),
      .crd_o    (fab_rsp_crd_o)
  );

  always_comb begin
    obs_wack_o = '0;
    if (rsp_valid_o && (rsp_chk_flit.op == OP_WR_ACK)) begin
      obs_wack_o.valid   = 1'b1;
      obs_wack_o.ordered = rsp_chk_flit.ordered;
      obs_wack_o.domain  = rsp_chk_flit.domain;
      obs_wack_o.seq     = rsp_chk_flit.seq;
      obs_wack_o.txn     = rsp_chk_flit.txn;
      obs_wack_o.err     = rsp_chk_flit.err;
    end
  end

  // DAT IN
  logic                  dati_arrive;
  logic                  dati_drop;
  logic                  dati_chk_valid;
  logic [8*DatBytes-1:0] dati_chk_data;
  // The header parity ends at the check. Only the data parity goes on with the data.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  DatBytes-1:0] dati_chk_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  dati_hdr_err;
  logic                  dati_data_err;

  ckb_fab_rx #(
      .Bytes  (DatBytes),
      .HdrMask(DatHdrMask)
  ) u_dati_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (fab_dati_valid_i),
      .data_i    ({fab_dati_hdr_i, fab_dati_data_i}),
      .par_i     ({fab_dati_hpar_i, fab_dati_dpar_i}),
      .accept_i  (link_ok),
      .arrive_o  (dati_arrive),
      .drop_i    (dati_drop),
      .inj_en_i  (inj_dati),
      .inj_bit_i (dat_inj_bit),
      .inj_fire_o(fire_dati),
      .valid_o   (dati_chk_valid),
      .data_o    (dati_chk_data),
      .par_o     (dati_chk_par),
      .hdr_err_o (dati_hdr_err),
      .data_err_o(dati_data_err)
  );

  assign dati_valid_o = dati_chk_valid && !dati_hdr_err;
  assign dati_hdr_o   = dati_chk_data[HalfW+:DatHdrW];
  assign dati_data_o  = dati_chk_data[HalfW-1:0];
  assign dati_par_o   = dati_chk_par[HalfBytes-1:0];
  assign dati_perr_o  = dati_valid_o && dati_data_err;

  ckb_fab_rx_crd #(
      .Depth(DatiDepth)
  ) u_dati_crd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_ok_i(link_ok),
      .arrive_i (dati_arrive),
      .drop_o   (dati_drop),
      .free_i   ({1'b0, dati_chk_valid}),
      .crd_o    (fab_dati_crd_o)
  );

  // INJECTION FIRED
  assign inj_fire_o = (inj_req && req_send) || (inj_dato && dato_send) ||
      (inj_srsp && srsp_send) || fire_snp || fire_rsp || fire_dati;

  // FAULT PORTS
  // Index map: 0 REQ egress, 1 DAT out egress, 2 SRSP egress, 3 SNP and RSP header, 4 DAT in
  // header or data, 5 link and protocol.
  ckb_fault_t [1:0] dato_events;
  ckb_fault_t [1:0] hdr_events;
  ckb_fault_t [7:0] proto_events;
  logic [TxnW-1:0] dati_chk_txn;

  assign dati_chk_txn = dati_chk_data[HalfW+:TxnW];

  always_comb begin
    fault_o[0] = '0;
    fault_o[0].valid = (req_perr != '0);
    fault_o[0].code = FC_REQ_EGR_PAR;
    fault_o[0].index = req_chk_txn_q;

    dato_events[0].valid = (dato_perr[HalfBytes+:DatHdrBytes] != '0);
    dato_events[0].code = FC_DATO_HDR_PAR;
    dato_events[0].index = dato_chk_txn_q;
    dato_events[1].valid = (dato_perr[HalfBytes-1:0] != '0);
    dato_events[1].code = FC_DATO_DATA_PAR;
    dato_events[1].index = dato_chk_txn_q;

    fault_o[2] = '0;
    fault_o[2].valid = (srsp_perr != '0);
    fault_o[2].code = FC_SRSP_EGR_PAR;
    fault_o[2].index = srsp_chk_txn_q;

    hdr_events[0].valid = snp_chk_valid && snp_hdr_err;
    hdr_events[0].code = FC_SNP_HDR_PAR;
    hdr_events[0].index = snp_chk_flit.txn;
    hdr_events[1].valid = rsp_chk_valid && rsp_hdr_err;
    hdr_events[1].code = FC_RSP_HDR_PAR;
    hdr_events[1].index = rsp_chk_flit.txn;

    fault_o[4] = '0;
    fault_o[4].valid = dati_chk_valid && (dati_hdr_err || dati_data_err);
    fault_o[4].code = dati_hdr_err ? FC_DATI_HDR_PAR : FC_DATI_PAR;
    fault_o[4].index = dati_chk_txn;

    proto_events[0].valid = link_lost;
    proto_events[0].code = FC_LINK_LOST;
    proto_events[0].index = '0;
    proto_events[1].valid = acq_over;
    proto_events[2].valid = rel_over;
    proto_events[3].valid = dat_over;
    proto_events[4].valid = srsp_over;
    proto_events[5].valid = snp_drop;
    proto_events[6].valid = rsp_drop;
    proto_events[7].valid = dati_drop;
    for (int unsigned i = 1; i < 8; i++) begin
      proto_events[i].code  = FC_PROTO;
      proto_events[i].index = 8'(i - 1);
    end
  end

  ckb_fab_fault_mux #(
      .N(2)
  ) u_dato_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(dato_events),
      .fault_o(fault_o[1])
  );

  ckb_fab_fault_mux #(
      .N(2)
  ) u_hdr_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(hdr_events),
      .fault_o(fault_o[3])
  );

  ckb_fab_fault_mux #(
      .N(8)
  ) u_proto_fault (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(proto_events),
      .fault_o(fault_o[5])
  );

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_snp_buf_room, snp_push |-> snp_push_ready)
  `CKB_ASSERT(a_snp_one_out, !(snp_pop && snp_bypass))
  `CKB_ASSERT(a_snp_buf_range, snp_count <= ($clog2(SnpDepth + 1))'(SnpDepth))
  `CKB_ASSERT(a_pool_range, (acq_crd <= CrdW'(CrdMax)) && (srsp_crd <= CrdW'(CrdMax)))
  `CKB_ASSERT(a_req_valid_up, fab_req_valid_o |-> link_up_o)
  `CKB_ASSERT(a_dato_valid_up, fab_dato_valid_o |-> link_up_o)
  `CKB_ASSERT(a_srsp_valid_up, fab_srsp_valid_o |-> link_up_o)
  `CKB_ASSERT(a_crd_up, (fab_snp_crd_o || fab_rsp_crd_o || fab_dati_crd_o) |-> link_up_o)
  `CKB_COVER(c_link_lost, link_lost)
  `CKB_COVER(c_snp_buf_full, snp_count == ($clog2(SnpDepth + 1))'(SnpDepth))
  `CKB_COVER(c_rel_pool_full, rel_crd == CrdW'(CrdMax))
  `CKB_COVER(c_dat_pool_full, dat_crd == CrdW'(CrdMax))

  // Handshakes hold only while the link is up, because a link loss empties every queue.
  `CKB_ASSERT_HANDSHAKE(a_dato_hs, dato_valid_i, dato_ready_o, dato_data_i, clk_i,
                        (rst_ni && link_ok))
  `CKB_ASSERT_HANDSHAKE(a_srsp_hs, srsp_valid_i, srsp_ready_o, srsp_flit_i, clk_i,
                        (rst_ni && link_ok))
  `CKB_ASSERT_HANDSHAKE(a_snp_hs, snp_valid_o, snp_ready_i, snp_flit_o, clk_i, (rst_ni && link_ok))

endmodule
