// Unit testbench of the fabric port with a fabric model and engine models.
module tb_fab;
  timeunit 1ns; timeprecision 1ps;

  import ckb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset is asserted with an edge at the start, so a random start state is cleared at once.
  initial #0.2 rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                           fab_req_valid;
  logic         [      FlitW-1:0] fab_req_flit;
  logic         [  FlitBytes-1:0] fab_req_par;
  logic         [            1:0] fab_req_crd;
  logic                           fab_dato_valid;
  logic         [    DatHdrW-1:0] fab_dato_hdr;
  logic         [DatHdrBytes-1:0] fab_dato_hpar;
  logic         [      HalfW-1:0] fab_dato_data;
  logic         [  HalfBytes-1:0] fab_dato_dpar;
  logic                           fab_dato_crd;
  logic                           fab_srsp_valid;
  logic         [      FlitW-1:0] fab_srsp_flit;
  logic         [  FlitBytes-1:0] fab_srsp_par;
  logic                           fab_srsp_crd;
  logic                           fab_snp_valid;
  logic         [      FlitW-1:0] fab_snp_flit;
  logic         [  FlitBytes-1:0] fab_snp_par;
  logic                           fab_snp_crd;
  logic                           fab_rsp_valid;
  logic         [      FlitW-1:0] fab_rsp_flit;
  logic         [  FlitBytes-1:0] fab_rsp_par;
  logic                           fab_rsp_crd;
  logic                           fab_dati_valid;
  logic         [    DatHdrW-1:0] fab_dati_hdr;
  logic         [DatHdrBytes-1:0] fab_dati_hpar;
  logic         [      HalfW-1:0] fab_dati_data;
  logic         [  HalfBytes-1:0] fab_dati_dpar;
  logic                           fab_dati_crd;
  logic                           fab_link_req;
  logic                           fab_link_ack;
  logic                           link_en;
  logic                           link_up;
  logic                           wr_acq_valid;
  logic                           wr_acq_ready;
  ckb_flit_t                      wr_acq_flit;
  logic         [  AddrBytes-1:0] wr_acq_apar;
  logic                           rd_acq_valid;
  logic                           rd_acq_ready;
  ckb_flit_t                      rd_acq_flit;
  logic         [  AddrBytes-1:0] rd_acq_apar;
  logic                           rel_valid;
  logic                           rel_ready;
  ckb_flit_t                      rel_flit;
  logic         [  AddrBytes-1:0] rel_apar;
  logic                           dato_valid;
  logic                           dato_ready;
  ckb_dat_hdr_t                   dato_hdr;
  logic         [      HalfW-1:0] dato_data;
  logic         [  HalfBytes-1:0] dato_par;
  logic                           srsp_valid;
  logic                           srsp_ready;
  ckb_flit_t                      srsp_flit;
  logic         [       CrdW-1:0] rel_crd;
  logic         [       CrdW-1:0] dat_crd;
  logic                           rsp_valid;
  ckb_flit_t                      rsp_flit;
  logic                           snp_valid;
  logic                           snp_ready;
  ckb_flit_t                      snp_flit;
  logic                           dati_valid;
  ckb_dat_hdr_t                   dati_hdr;
  logic         [      HalfW-1:0] dati_data;
  logic         [  HalfBytes-1:0] dati_par;
  logic                           dati_perr;
  ckb_fault_t   [            5:0] fault;
  ckb_inj_t                       inj;
  logic                           inj_fire;
  ckb_obs_t                       obs_wrline;
  ckb_obs_t                       obs_wack;

  ckb_fab dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fab_req_valid_o (fab_req_valid),
      .fab_req_flit_o  (fab_req_flit),
      .fab_req_par_o   (fab_req_par),
      .fab_req_crd_i   (fab_req_crd),
      .fab_dato_valid_o(fab_dato_valid),
      .fab_dato_hdr_o  (fab_dato_hdr),
      .fab_dato_hpar_o (fab_dato_hpar),
      .fab_dato_data_o (fab_dato_data),
      .fab_dato_dpar_o (fab_dato_dpar),
      .fab_dato_crd_i  (fab_dato_crd),
      .fab_srsp_valid_o(fab_srsp_valid),
      .fab_srsp_flit_o (fab_srsp_flit),
      .fab_srsp_par_o  (fab_srsp_par),
      .fab_srsp_crd_i  (fab_srsp_crd),
      .fab_snp_valid_i (fab_snp_valid),
      .fab_snp_flit_i  (fab_snp_flit),
      .fab_snp_par_i   (fab_snp_par),
      .fab_snp_crd_o   (fab_snp_crd),
      .fab_rsp_valid_i (fab_rsp_valid),
      .fab_rsp_flit_i  (fab_rsp_flit),
      .fab_rsp_par_i   (fab_rsp_par),
      .fab_rsp_crd_o   (fab_rsp_crd),
      .fab_dati_valid_i(fab_dati_valid),
      .fab_dati_hdr_i  (fab_dati_hdr),
      .fab_dati_hpar_i (fab_dati_hpar),
      .fab_dati_data_i (fab_dati_data),
      .fab_dati_dpar_i (fab_dati_dpar),
      .fab_dati_crd_o  (fab_dati_crd),
      .fab_link_req_o  (fab_link_req),
      .fab_link_ack_i  (fab_link_ack),
      .link_en_i       (link_en),
      .link_up_o       (link_up),
      .wr_acq_valid_i  (wr_acq_valid),
      .wr_acq_ready_o  (wr_acq_ready),
      .wr_acq_flit_i   (wr_acq_flit),
      .wr_acq_apar_i   (wr_acq_apar),
      .rd_acq_valid_i  (rd_acq_valid),
      .rd_acq_ready_o  (rd_acq_ready),
      .rd_acq_flit_i   (rd_acq_flit),
      .rd_acq_apar_i   (rd_acq_apar),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_flit_i      (rel_flit),
      .rel_apar_i      (rel_apar),
      .dato_valid_i    (dato_valid),
      .dato_ready_o    (dato_ready),
      .dato_hdr_i      (dato_hdr),
      .dato_data_i     (dato_data),
      .dato_par_i      (dato_par),
      .srsp_valid_i    (srsp_valid),
      .srsp_ready_o    (srsp_ready),
      .srsp_flit_i     (srsp_flit),
      .rel_crd_o       (rel_crd),
      .dat_crd_o       (dat_crd),
      .rsp_valid_o     (rsp_valid),
      .rsp_flit_o      (rsp_flit),
      .snp_valid_o     (snp_valid),
      .snp_ready_i     (snp_ready),
      .snp_flit_o      (snp_flit),
      .dati_valid_o    (dati_valid),
      .dati_hdr_o      (dati_hdr),
      .dati_data_o     (dati_data),
      .dati_par_o      (dati_par),
      .dati_perr_o     (dati_perr),
      .fault_o         (fault),
      .inj_i           (inj),
      .inj_fire_o      (inj_fire),
      .obs_wrline_o    (obs_wrline),
      .obs_wack_o      (obs_wack)
  );

  // The safety unit adds two cycles on the way to the fault pins, within the budget of eight.
  localparam int FaultLatencyMax = 6;

  // SCOREBOARD STATE
  int errors = 0;
  int cycle = 0;

  typedef struct {
    int cycle;
    int port;
    ckb_fault_e code;
    logic [7:0] index;
  } fault_rec_t;

  fault_rec_t fault_log[$];
  ckb_flit_t req_log[$];
  int req_cycle_log[$];
  int snp_crd_pulses = 0;
  int rsp_crd_pulses = 0;
  int dati_crd_pulses = 0;
  int fire_count = 0;
  int wrline_obs = 0;
  int wack_obs = 0;
  int up_seen_cycle = -1;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [FlitBytes-1:0] gen_par(input logic [FlitW-1:0] value);
    logic [FlitBytes-1:0] parity;
    for (int i = 0; i < FlitBytes; i++) begin
      parity[i] = 1'b1;
      for (int b = 0; b < 8; b++) parity[i] ^= value[8*i+b];
    end
    return parity;
  endfunction

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (fab_req_valid || fab_dato_valid || fab_srsp_valid || fab_snp_crd || fab_rsp_crd ||
          fab_dati_crd || fab_link_req)
        fail("output active in reset");
      if (rsp_valid || snp_valid || dati_valid || obs_wrline.valid || obs_wack.valid)
        fail("engine or observation output active in reset");
    end else begin
      // a write-line is observed as its flit is on the REQ pins
      if (obs_wrline.valid && !fab_req_valid) fail("write-line observed with no flit on REQ");
      if (!link_up && (fab_req_valid || fab_dato_valid || fab_srsp_valid || fab_snp_crd ||
                       fab_rsp_crd || fab_dati_crd))
        fail("valid or credit output while the link is down");
      for (int p = 0; p < 6; p++) begin
        if (fault[p].valid) begin
          fault_log.push_back('{cycle, p, fault[p].code, fault[p].index});
        end
      end
      if (fab_req_valid) begin
        logic [FlitBytes-1:0] expect_par;
        req_log.push_back(fab_req_flit);
        req_cycle_log.push_back(cycle);
      end
      if (fab_snp_crd) snp_crd_pulses++;
      if (fab_rsp_crd) rsp_crd_pulses++;
      if (fab_dati_crd) dati_crd_pulses++;
      if (inj_fire) fire_count++;
      if (obs_wrline.valid) wrline_obs++;
      if (obs_wack.valid) wack_obs++;
    end
  end

  // DRIVER HELPERS
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic idle_inputs();
    fab_req_crd = '0;
    fab_dato_crd = 1'b0;
    fab_srsp_crd = 1'b0;
    fab_snp_valid = 1'b0;
    fab_snp_flit = '0;
    fab_snp_par = '1;
    fab_rsp_valid = 1'b0;
    fab_rsp_flit = '0;
    fab_rsp_par = '1;
    fab_dati_valid = 1'b0;
    fab_dati_hdr = '0;
    fab_dati_hpar = '1;
    fab_dati_data = '0;
    fab_dati_dpar = '1;
    wr_acq_valid = 1'b0;
    wr_acq_flit = '0;
    wr_acq_apar = '1;
    rd_acq_valid = 1'b0;
    rd_acq_flit = '0;
    rd_acq_apar = '1;
    rel_valid = 1'b0;
    rel_flit = '0;
    rel_apar = '1;
    dato_valid = 1'b0;
    dato_hdr = '0;
    dato_data = '0;
    dato_par = '1;
    srsp_valid = 1'b0;
    srsp_flit = '0;
    snp_ready = 1'b1;
    inj = '0;
  endtask

  // Lower each engine valid only once it has been taken, to keep the handshake rules.
  task automatic finish_valids();
    logic took_rel, took_wr, took_rd, took_dato, took_srsp;
    int guard = 0;
    while (rel_valid || wr_acq_valid || rd_acq_valid || dato_valid || srsp_valid) begin
      #0.1;
      took_rel  = rel_ready;
      took_wr   = wr_acq_ready;
      took_rd   = rd_acq_ready;
      took_dato = dato_ready;
      took_srsp = srsp_ready;
      step();
      if (took_rel) rel_valid = 1'b0;
      if (took_wr) wr_acq_valid = 1'b0;
      if (took_rd) rd_acq_valid = 1'b0;
      if (took_dato) dato_valid = 1'b0;
      if (took_srsp) srsp_valid = 1'b0;
      if (++guard > 200) begin
        fail("engine valid never taken");
        return;
      end
    end
  endtask

  task automatic give_credits(input int acq, input int rel, input int dat, input int srsp);
    int most;
    most = acq;
    if (rel > most) most = rel;
    if (dat > most) most = dat;
    if (srsp > most) most = srsp;
    for (int i = 0; i < most; i++) begin
      fab_req_crd[0] = (i < acq);
      fab_req_crd[1] = (i < rel);
      fab_dato_crd   = (i < dat);
      fab_srsp_crd   = (i < srsp);
      step();
    end
    fab_req_crd  = '0;
    fab_dato_crd = 1'b0;
    fab_srsp_crd = 1'b0;
    step(3);
  endtask

  task automatic bring_up();
    int waited = 0;
    link_en = 1'b1;
    while (!fab_link_req) begin
      step();
      if (++waited > 20) begin
        fail("link request never rose");
        return;
      end
    end
    step(2);
    fab_link_ack = 1'b1;
    waited = 0;
    while (!link_up) begin
      step();
      if (++waited > 20) begin
        fail("link never came up");
        return;
      end
    end
  endtask

  function automatic int count_faults(input int port, input ckb_fault_e code, input int since);
    int n = 0;
    foreach (fault_log[i]) begin
      if (fault_log[i].port == port && fault_log[i].code == code && fault_log[i].cycle >= since)
        n++;
    end
    return n;
  endfunction

  task automatic expect_fault(input int port, input ckb_fault_e code, input int since,
                              input logic [7:0] index, input string what);
    int found = 0;
    foreach (fault_log[i]) begin
      if (fault_log[i].port == port && fault_log[i].code == code &&
          fault_log[i].cycle >= since) begin
        found = 1;
        if (fault_log[i].cycle - since > FaultLatencyMax)
          fail($sformatf("%s: fault late by %0d cycles", what, fault_log[i].cycle - since));
        if (fault_log[i].index != index)
          fail($sformatf("%s: index %0d, expected %0d", what, fault_log[i].index, index));
      end
    end
    if (!found) fail($sformatf("%s: fault %s not seen on port %0d", what, code.name(), port));
  endtask

  function automatic ckb_flit_t make_flit(input ckb_op_e op, input int txn,
                                          input logic [39:0] addr);
    ckb_flit_t flit = '0;
    flit.op   = op;
    flit.txn  = 8'(txn);
    flit.addr = {addr[39:6], 6'b0};
    return flit;
  endfunction

  // TESTS
  task automatic test_reset_and_link();
    int since;
    // The fabric holds its acknowledge high from prior; no request until it falls.
    fab_link_ack = 1'b1;
    link_en = 1'b1;
    step(10);
    if (fab_link_req) fail("request raised while acknowledge still high");
    fab_link_ack = 1'b0;
    step(4);
    if (!fab_link_req) fail("request not raised after acknowledge fell");
    if (link_up) fail("link up prior acknowledge");
    since = cycle;
    fab_link_ack = 1'b1;
    step(4);
    if (!link_up) fail("link not up after acknowledge");
    step(40);
    if (snp_crd_pulses != 8) fail($sformatf("SNP credits granted %0d, expected 8", snp_crd_pulses));
    if (rsp_crd_pulses != 16)
      fail($sformatf("RSP credits granted %0d, expected 16", rsp_crd_pulses));
    if (dati_crd_pulses != 16)
      fail($sformatf("DAT in credits granted %0d, expected 16", dati_crd_pulses));
    if (count_faults(5, FC_LINK_LOST, 0) != 0) fail("link lost reported at bring-up");
  endtask

  task automatic test_credits();
    int sent = 0;
    give_credits(3, 0, 0, 0);
    if (rel_crd != 0) fail("release credits nonzero");
    wr_acq_valid = 1'b1;
    for (int i = 0; i < 10; i++) begin
      wr_acq_flit = make_flit(OP_GET_OWN, sent, 40'h10_0000 + 64 * sent);
      wr_acq_apar = odd_par_addr(wr_acq_flit.addr);
      #0.1;
      if (wr_acq_ready) sent++;
      step();
    end
    if (sent != 3) fail($sformatf("sent %0d acquire flits on 3 credits", sent));
    fab_req_crd[0] = 1'b1;
    step();
    fab_req_crd[0] = 1'b0;
    finish_valids();
    give_credits(0, 5, 7, 2);
    if (rel_crd != 5) fail($sformatf("rel_crd_o %0d, expected 5", rel_crd));
    if (dat_crd != 7) fail($sformatf("dat_crd_o %0d, expected 7", dat_crd));
    // drain the release pool and DAT pool so later tests start from a known count
    rel_valid = 1'b1;
    rel_flit  = make_flit(OP_RELEASE, 1, 40'h2000);
    rel_apar  = odd_par_addr(rel_flit.addr);
    while (rel_crd > 1) step();
    finish_valids();
    dato_valid = 1'b1;
    while (dat_crd > 1) step();
    finish_valids();
    srsp_valid = 1'b1;
    srsp_flit  = make_flit(OP_SNP_RSP, 3, 40'h4000);
    finish_valids();
    finish_valids();
    srsp_valid = 1'b1;
    finish_valids();
    step(4);
  endtask

  // Both classes always have a flit and a credit: expect eight release flits, then one acquire.
  task automatic test_priority();
    int first;
    int run;
    int acq_seen = 0;
    int wr_seen = 0;
    int rd_seen = 0;
    req_log.delete();
    req_cycle_log.delete();
    give_credits(20, 60, 0, 0);
    rel_valid = 1'b1;
    wr_acq_valid = 1'b1;
    rd_acq_valid = 1'b1;
    rel_flit = make_flit(OP_RELEASE, 9, 40'h8000);
    rel_apar = odd_par_addr(rel_flit.addr);
    wr_acq_flit = make_flit(OP_GET_OWN, 1, 40'h9000);
    wr_acq_apar = odd_par_addr(wr_acq_flit.addr);
    rd_acq_flit = make_flit(OP_RD_ONCE, 2, 40'hA000);
    rd_acq_apar = odd_par_addr(rd_acq_flit.addr);
    step(54);
    finish_valids();
    step(4);
    // expected: 8 release, 1 acquire, repeated, acquire alternating write and read engine
    run = 0;
    foreach (req_log[i]) begin
      ckb_flit_t flit = req_log[i];
      if (flit.op == OP_RELEASE) begin
        if (!flit.rel_class) fail("release flit without rel_class");
        run++;
        if (run > 8) fail($sformatf("release run of %0d with acquire waiting", run));
      end else begin
        if (flit.rel_class) fail("acquire flit with rel_class");
        if (i < 48 && run != 8) fail($sformatf("acquire after a release run of %0d", run));
        run = 0;
        acq_seen++;
        if (flit.op == OP_GET_OWN) wr_seen++;
        if (flit.op == OP_RD_ONCE) rd_seen++;
      end
    end
    if (req_log.size() < 50) fail($sformatf("only %0d REQ flits sent", req_log.size()));
    if (acq_seen < 5) fail($sformatf("only %0d acquire flits in the mix", acq_seen));
    if (wr_seen - rd_seen > 1 || rd_seen - wr_seen > 1)
      fail($sformatf("acquire round robin uneven: %0d write, %0d read", wr_seen, rd_seen));
    // when no release is waiting, acquire goes at once
    step(2);
    req_log.delete();
    wr_acq_valid = 1'b1;
    step(2);
    finish_valids();
    step(3);
    if (req_log.size() != 3)
      fail($sformatf("acquire alone: %0d flits, expected 3", req_log.size()));
    // drain what is left of the release pool
    rel_valid = 1'b1;
    while (rel_crd > 1) step();
    finish_valids();
    wr_acq_valid = 1'b1;
    while (dut.acq_crd > 1) step();
    finish_valids();
    step(4);
  endtask

  task automatic test_req_parity();
    ckb_flit_t flit;
    logic [FlitBytes-1:0] expect_par;
    int since;
    give_credits(0, 4, 4, 0);
    // a write-line with carried address parity
    flit = make_flit(OP_WR_LINE, 77, 40'hAB_CDEF_1240);
    flit.mask = 64'hFFFF_0000_1234_5678;
    flit.domain = 6'd5;
    flit.seq = 8'd200;
    flit.ordered = 1'b1;
    rel_valid = 1'b1;
    rel_flit = flit;
    rel_apar = odd_par_addr(flit.addr);
    wrline_obs = 0;
    step();
    rel_valid = 1'b0;
    if (!fab_req_valid) fail("write-line not driven");
    flit.rel_class = 1'b1;
    if (fab_req_flit != flit) fail("write-line flit differs");
    expect_par = gen_par(flit);
    if (fab_req_par != expect_par)
      fail($sformatf("REQ parity %h, expected %h", fab_req_par, expect_par));
    if (!obs_wrline.valid || obs_wrline.seq != 8'd200 || obs_wrline.domain != 6'd5 ||
        obs_wrline.txn != 8'd77 || !obs_wrline.ordered)
      fail("write-line observation wrong");
    step(10);
    if (count_faults(0, FC_REQ_EGR_PAR, 0) != 0) fail("egress fault on a good flit");
    // wrong carried address parity on byte 3 reaches the pins and is caught at egress
    since = cycle;
    rel_valid = 1'b1;
    rel_flit = make_flit(OP_RELEASE, 33, 40'h12_3456_7880);
    rel_apar = odd_par_addr(rel_flit.addr) ^ 5'b00010;
    step();
    rel_valid = 1'b0;
    if (fab_req_par[3] == gen_par(fab_req_flit) [3]) fail("address parity not carried");
    step(10);
    expect_fault(0, FC_REQ_EGR_PAR, since, 8'd33, "carried address parity");
    // DAT out: header parity generated, data parity passed as given
    dato_valid = 1'b1;
    dato_hdr   = '{rsvd: 6'd0, err: 1'b0, beat: 1'b1, txn: 8'd45};
    dato_data  = {8{32'hDEAD_BEEF}};
    dato_par   = gen_par(dato_data);
    step();
    dato_valid = 1'b0;
    if (!fab_dato_valid || fab_dato_data != dato_data || fab_dato_hdr != dato_hdr)
      fail("DAT out beat wrong");
    if (fab_dato_dpar != dato_par) fail("DAT out data parity not passed");
    if (fab_dato_hpar != {odd_par8(dato_hdr[15:8]), odd_par8(dato_hdr[7:0])})
      fail("DAT out header parity wrong");
    since = cycle;
    dato_valid = 1'b1;
    dato_par = gen_par(dato_data) ^ 32'h0001_0000;
    step();
    dato_valid = 1'b0;
    step(10);
    expect_fault(1, FC_DATO_DATA_PAR, since, 8'd45, "DAT out data parity");
    if (count_faults(1, FC_DATO_HDR_PAR, 0) != 0) fail("header fault on a data error");
    dato_valid = 1'b1;
    while (dat_crd > 1) step();
    finish_valids();
    rel_valid = 1'b1;
    while (rel_crd > 1) step();
    finish_valids();
    step(4);
  endtask

  task automatic send_snp(input ckb_flit_t flit, input logic [FlitBytes-1:0] flip);
    fab_snp_valid = 1'b1;
    fab_snp_flit  = flit;
    fab_snp_par   = gen_par(flit) ^ flip;
    step();
    fab_snp_valid = 1'b0;
  endtask

  task automatic send_rsp(input ckb_flit_t flit, input logic [FlitBytes-1:0] flip);
    fab_rsp_valid = 1'b1;
    fab_rsp_flit  = flit;
    fab_rsp_par   = gen_par(flit) ^ flip;
    step();
    fab_rsp_valid = 1'b0;
  endtask

  task automatic send_dati(input ckb_dat_hdr_t hdr, input logic [HalfW-1:0] data,
                           input logic [1:0] hflip, input logic [HalfBytes-1:0] dflip);
    fab_dati_valid = 1'b1;
    fab_dati_hdr   = hdr;
    fab_dati_hpar  = {odd_par8(hdr[15:8]), odd_par8(hdr[7:0])} ^ hflip;
    fab_dati_data  = data;
    fab_dati_dpar  = gen_par(data) ^ dflip;
    step();
    fab_dati_valid = 1'b0;
  endtask

  task automatic test_inbound();
    ckb_flit_t flit;
    ckb_dat_hdr_t hdr;
    int since;
    int got;
    int prior;
    // an empty buffer passes a snoop two edges after the pins, and SRSP leaves one edge after
    // its valid, which leaves the engine three cycles of the six-cycle snoop budget
    give_credits(0, 0, 0, 1);
    snp_ready = 1'b1;
    fab_snp_valid = 1'b1;
    fab_snp_flit = make_flit(OP_SNP_INV, 44, 40'h44_0000_0000);
    fab_snp_par = gen_par(fab_snp_flit);
    #0.1;
    if (snp_valid) fail("snoop presented in its pin cycle");
    step();
    fab_snp_valid = 1'b0;
    #0.1;
    if (snp_valid) fail("snoop presented one edge after the pins");
    step();
    #0.1;
    if (!snp_valid || snp_flit.txn != 8'd44) fail("snoop not presented two edges after the pins");
    srsp_valid = 1'b1;
    srsp_flit  = make_flit(OP_SNP_RSP, 44, 40'h44_0000_0000);
    #0.1;
    if (!srsp_ready) fail("SRSP not ready with a credit");
    step();
    srsp_valid = 1'b0;
    #0.1;
    if (!fab_srsp_valid || fab_srsp_flit[15:8] != 8'd44)
      fail("SRSP not driven one edge after valid");
    step(3);
    // good snoop reaches the engine, bad snoop is dropped and reported
    flit = make_flit(OP_SNP_INV, 12, 40'h55_0000_0040);
    snp_ready = 1'b0;
    send_snp(flit, '0);
    step(3);
    if (!snp_valid || snp_flit != flit) fail("snoop not presented");
    prior = snp_crd_pulses;
    snp_ready = 1'b1;
    step();
    snp_ready = 1'b0;
    step(3);
    if (snp_crd_pulses != prior + 1) fail("snoop credit not returned after pop");
    since = cycle;
    send_snp(flit, 32'h0000_0100);
    step(10);
    if (snp_valid) fail("snoop with a header parity error presented");
    expect_fault(3, FC_SNP_HDR_PAR, since, 8'd12, "SNP header parity");
    if (snp_crd_pulses != prior + 2) fail("dropped snoop did not return its credit");
    snp_ready = 1'b1;
    // eight snoops held by the engine fill the buffer exactly
    snp_ready = 1'b0;
    for (int i = 0; i < 8; i++) send_snp(make_flit(OP_SNP_INV, i, 40'h1000 * i), '0);
    step(4);
    if (dut.snp_count != 8) fail($sformatf("snoop buffer holds %0d, expected 8", dut.snp_count));
    got = 0;
    snp_ready = 1'b1;
    for (int i = 0; i < 12; i++) begin
      #0.1;
      if (snp_valid) begin
        if (snp_flit.txn != 8'(got)) fail("snoop order");
        got++;
      end
      step();
    end
    if (got != 8) fail($sformatf("popped %0d snoops, expected 8", got));
    step(10);
    // write-ack passes to the engines with its observation
    flit = make_flit(OP_WR_ACK, 90, 40'h0);
    flit.domain = 6'd3;
    flit.seq = 8'd17;
    flit.err = 1'b1;
    wack_obs = 0;
    send_rsp(flit, '0);
    step(1);
    #0.1;
    if (!rsp_valid || rsp_flit != flit) fail("write-ack not presented");
    if (!obs_wack.valid || obs_wack.seq != 8'd17 || obs_wack.txn != 8'd90 || !obs_wack.err ||
        obs_wack.domain != 6'd3)
      fail("write-ack observation wrong");
    step(3);
    since = cycle;
    send_rsp(flit, 32'h8000_0000);
    step(10);
    expect_fault(3, FC_RSP_HDR_PAR, since, 8'd90, "RSP header parity");
    if (wack_obs != 1) fail("dropped write-ack observed");
    // DAT in: data parity error passes with dati_perr_o, header error drops the beat
    hdr   = '{rsvd: 6'd0, err: 1'b0, beat: 1'b0, txn: 8'd21};
    since = cycle;
    send_dati(hdr, {8{32'h0123_4567}}, 2'b00, 32'h0000_0004);
    got = 0;
    for (int i = 0; i < 4; i++) begin
      #0.1;
      if (dati_valid) begin
        got++;
        if (!dati_perr) fail("dati_perr_o low on a data parity error");
        if (dati_par != (gen_par({8{32'h0123_4567}}) ^ 32'h4)) fail("DAT in parity not passed");
        if (dati_hdr != hdr) fail("DAT in header wrong");
      end
      step();
    end
    if (got != 1) fail("DAT in beat with data error not passed");
    step(8);
    expect_fault(4, FC_DATI_PAR, since, 8'd21, "DAT in data parity");
    since = cycle;
    send_dati(hdr, '0, 2'b10, '0);
    got = 0;
    for (int i = 0; i < 4; i++) begin
      #0.1;
      if (dati_valid) got++;
      step();
    end
    if (got != 0) fail("DAT in beat with header error passed");
    step(8);
    expect_fault(4, FC_DATI_HDR_PAR, since, 8'd21, "DAT in header parity");
  endtask

  task automatic test_protocol();
    int since;
    // a credit past 64 in the release pool
    since = cycle;
    give_credits(0, 65, 0, 0);
    step(4);
    if (rel_crd != 64) fail($sformatf("release pool at %0d after 65 pulses", rel_crd));
    expect_fault(5, FC_PROTO, since + 62, 8'd1, "release credit overflow");
    // an RSP flit beyond the 16 credits granted
    since = cycle;
    for (int i = 0; i < 17; i++) begin
      fab_rsp_valid = 1'b1;
      fab_rsp_flit  = make_flit(OP_GRANT, i, 40'h0);
      fab_rsp_par   = gen_par(fab_rsp_flit);
      @(negedge clk);
    end
    fab_rsp_valid = 1'b0;
    step(10);
    // The credits returned during the burst count, so the burst fits; hold them back instead.
    if (count_faults(5, FC_PROTO, since) != 0) fail("protocol fault within the credit budget");
    force dut.u_rsp_crd.crd_q = 1'b0;
    step(20);
    since = cycle;
    for (int i = 0; i < 17; i++) begin
      fab_rsp_valid = 1'b1;
      fab_rsp_flit  = make_flit(OP_GRANT, i, 40'h0);
      fab_rsp_par   = gen_par(fab_rsp_flit);
      @(negedge clk);
    end
    fab_rsp_valid = 1'b0;
    release dut.u_rsp_crd.crd_q;
    step(10);
    expect_fault(5, FC_PROTO, since + 16, 8'd5, "RSP flit without credit");
    step(40);
  endtask

  task automatic test_injection();
    int since;
    int fires;
    // INJ_REQ flips a flit bit after parity generation
    give_credits(2, 0, 0, 0);
    fires = fire_count;
    inj   = '{armed: 1'b1, point: INJ_REQ, bit_idx: 9'd13};
    step(3);
    if (fire_count != fires) fail("injection fired without traffic");
    since = cycle;
    wr_acq_valid = 1'b1;
    wr_acq_flit = make_flit(OP_GET_OWN, 4, 40'h7000);
    wr_acq_apar = odd_par_addr(wr_acq_flit.addr);
    #0.1;
    if (!inj_fire) fail("inj_fire_o not pulsed with the flit");
    step();
    inj = '0;
    wr_acq_valid = 1'b0;
    #0.1;
    if (fab_req_flit[13] == wr_acq_flit[13]) fail("injected bit not flipped at the pins");
    step(10);
    expect_fault(0, FC_REQ_EGR_PAR, since, 8'h04 ^ 8'h20, "INJ_REQ");
    // INJ_SNP flips a parity bit prior the inbound check
    inj   = '{armed: 1'b1, point: INJ_SNP, bit_idx: 9'd260};
    since = cycle;
    send_snp(make_flit(OP_SNP_INV, 66, 40'h3000), '0);
    #0.1;
    if (!inj_fire) fail("inj_fire_o not pulsed for INJ_SNP");
    step();
    inj = '0;
    step(10);
    expect_fault(3, FC_SNP_HDR_PAR, since, 8'd66, "INJ_SNP");
    // INJ_DATI on a data bit gives a data parity error, data passed
    inj   = '{armed: 1'b1, point: INJ_DATI, bit_idx: 9'd100};
    since = cycle;
    send_dati('{rsvd: 6'd0, err: 1'b0, beat: 1'b0, txn: 8'd9}, '0, 2'b00, '0);
    step();
    inj = '0;
    step(10);
    expect_fault(4, FC_DATI_PAR, since, 8'd9, "INJ_DATI");
    // INJ_SRSP and INJ_DATO
    give_credits(0, 0, 1, 1);
    inj = '{armed: 1'b1, point: INJ_SRSP, bit_idx: 9'd270};
    since = cycle;
    srsp_valid = 1'b1;
    srsp_flit = make_flit(OP_SNP_RSP, 8, 40'h3000);
    step();
    srsp_valid = 1'b0;
    inj = '0;
    step(10);
    expect_fault(2, FC_SRSP_EGR_PAR, since, 8'd8, "INJ_SRSP");
    inj = '{armed: 1'b1, point: INJ_DATO, bit_idx: 9'd305};
    since = cycle;
    dato_valid = 1'b1;
    dato_hdr = '{rsvd: 6'd0, err: 1'b0, beat: 1'b0, txn: 8'd50};
    dato_data = '0;
    dato_par = '1;
    step();
    dato_valid = 1'b0;
    inj = '0;
    step(10);
    expect_fault(1, FC_DATO_HDR_PAR, since, 8'd50, "INJ_DATO header parity");
    // DAT bit order: data 0 to 255, data parity 256 to 287, header 288 to 303, header parity
    // 304 and 305
    give_credits(0, 0, 2, 0);
    inj = '{armed: 1'b1, point: INJ_DATO, bit_idx: 9'd259};
    dato_valid = 1'b1;
    step();
    dato_valid = 1'b0;
    inj = '0;
    #0.1;
    if (fab_dato_dpar != ~32'h8) fail("INJ_DATO bit 259 did not flip data parity bit 3");
    step(2);
    inj = '{armed: 1'b1, point: INJ_DATO, bit_idx: 9'd290};
    dato_valid = 1'b1;
    step();
    dato_valid = 1'b0;
    inj = '0;
    #0.1;
    if (fab_dato_hdr != (dato_hdr ^ 16'h4)) fail("INJ_DATO bit 290 did not flip header bit 2");
    step(10);
    if (fire_count != fires + 7)
      fail($sformatf("%0d injections fired, expected 7", fire_count - fires));
  endtask

  task automatic test_link_loss();
    int since;
    int prior;
    give_credits(4, 0, 2, 0);
    if (rel_crd != 64) fail("release pool lost prior link loss");
    // a snoop waiting in the buffer is dropped by the link loss
    snp_ready = 1'b0;
    send_snp(make_flit(OP_SNP_INV, 1, 40'h100), '0);
    step(3);
    since = cycle;
    fab_link_ack = 1'b0;
    step(3);
    if (link_up) fail("link still up after acknowledge fell");
    if (rel_crd != 0 || dat_crd != 0 || dut.acq_crd != 0) fail("credits not zeroed");
    if (snp_valid) fail("buffered snoop kept over link loss");
    step(4);
    expect_fault(5, FC_LINK_LOST, since, 8'd0, "link lost");
    // the request falls, then rises again since the acknowledge is low
    step(4);
    if (!fab_link_req) fail("request not raised again");
    prior = snp_crd_pulses;
    fab_link_ack = 1'b1;
    step(40);
    if (!link_up) fail("link did not return");
    if (snp_crd_pulses != prior + 8) fail("snoop credits not granted again");
    snp_ready = 1'b1;
    // link_en falling takes the link down without a fault
    since = cycle;
    link_en = 1'b0;
    step(4);
    if (link_up || fab_link_req) fail("link_en low did not take the link down");
    step(4);
    if (count_faults(5, FC_LINK_LOST, since) != 0) fail("link lost on a requested drop");
    // the request stays low until the acknowledge falls
    link_en = 1'b1;
    step(6);
    if (fab_link_req) fail("request raised with acknowledge still high");
    fab_link_ack = 1'b0;
    step(4);
    if (!fab_link_req) fail("request not raised after acknowledge fell");
    fab_link_ack = 1'b1;
    step(40);
    if (!link_up) fail("link did not come back");
    // link_en falling while the request waits for the acknowledge withdraws the request
    since   = cycle;
    link_en = 1'b0;
    step(3);
    fab_link_ack = 1'b0;
    link_en = 1'b1;
    step(4);
    if (!fab_link_req || link_up) fail("request not waiting for the acknowledge");
    link_en = 1'b0;
    step(3);
    if (fab_link_req) fail("request kept after link_en fell while waiting");
    link_en = 1'b1;
    step(4);
    fab_link_ack = 1'b1;
    step(40);
    if (!link_up) fail("link did not come up after a withdrawn request");
    if (count_faults(5, FC_LINK_LOST, since) != 0) fail("link lost on a withdrawn request");
  endtask

  // Flits on the pins in the last cycle before the acknowledge falls were sent on the live link, so
  // a write-ack and a DAT in beat reach the engines. A snoop is dropped, because its answer would
  // go out on the next link.
  task automatic test_last_cycle_before_loss();
    ckb_flit_t flit;
    ckb_flit_t snoop;
    ckb_dat_hdr_t hdr;
    int got_rsp;
    int got_dati;
    int got_snp;
    got_rsp = 0;
    got_dati = 0;
    got_snp = 0;
    flit = make_flit(OP_WR_ACK, 33, 40'h0);
    snoop = make_flit(OP_SNP_INV, 2, 40'h200);
    hdr = '{rsvd: 6'd0, err: 1'b0, beat: 1'b1, txn: 8'd5};
    snp_ready = 1'b1;
    step(10);
    fab_rsp_valid = 1'b1;
    fab_rsp_flit = flit;
    fab_rsp_par = gen_par(flit);
    fab_snp_valid = 1'b1;
    fab_snp_flit = snoop;
    fab_snp_par = gen_par(snoop);
    fab_dati_valid = 1'b1;
    fab_dati_hdr = hdr;
    fab_dati_hpar = {odd_par8(hdr[15:8]), odd_par8(hdr[7:0])};
    fab_dati_data = {8{32'h89AB_CDEF}};
    fab_dati_dpar = gen_par({8{32'h89AB_CDEF}});
    step();
    fab_rsp_valid = 1'b0;
    fab_snp_valid = 1'b0;
    fab_dati_valid = 1'b0;
    fab_link_ack = 1'b0;
    for (int i = 0; i < 6; i++) begin
      #0.1;
      if (rsp_valid && (rsp_flit == flit)) got_rsp++;
      if (dati_valid && (dati_hdr == hdr)) got_dati++;
      if (snp_valid) got_snp++;
      step();
    end
    if (got_rsp != 1) fail($sformatf("write-ack of the last cycle presented %0d times", got_rsp));
    if (got_dati != 1) fail($sformatf("DAT in beat of the last cycle presented %0d times", got_dati));
    if (got_snp != 0) fail("snoop of the last cycle presented after the link fell");
    step(6);
    if (!fab_link_req) fail("request not raised again after the last-cycle flits");
    fab_link_ack = 1'b1;
    step(40);
    if (!link_up) fail("link did not return after the last-cycle flits");
  endtask

  // A forced end drops the read engine's queue, so a read-once that waits for an acquire credit
  // is withdrawn while the link is up. The port sends nothing for it, and the engine offers no
  // other read-once until the link goes down.
  task automatic test_read_once_withdrawn();
    int prior;
    if (dut.acq_crd != 0) fail("acquire credits left before the withdrawn read-once");
    prior = req_log.size();
    rd_acq_valid = 1'b1;
    rd_acq_flit = make_flit(OP_RD_ONCE, 9, 40'h12_3400_0040);
    rd_acq_apar = odd_par_addr(rd_acq_flit.addr);
    step(4);
    if (!link_up) fail("link down while the read-once waits");
    rd_acq_valid = 1'b0;
    step(4);
    give_credits(1, 0, 0, 0);
    step(6);
    if (req_log.size() != prior) fail("withdrawn read-once sent");
  endtask

  // RANDOM TRAFFIC
  // A fabric model that returns random credits and sends inbound flits only on credits it holds,
  // and engine models that keep the handshake rules. Pool counts and class order come from a
  // model kept here, one cycle behind the credit pins as the port registers them.
  logic rand_on = 1'b0;
  int m_pool[4];  // acquire, release, DAT out, SRSP
  logic [3:0] m_crd_q = '0;  // credit pulses seen at the last edge
  int m_given[4];
  int m_sent[4];
  int m_rel_run = 0;
  int m_last_acq = -1;  // 0 write engine, 1 read engine
  ckb_flit_t exp_rel[$];
  ckb_flit_t exp_wr[$];
  ckb_flit_t exp_rd[$];
  ckb_flit_t exp_srsp[$];
  logic [HalfW-1:0] exp_dato[$];
  ckb_flit_t exp_snp[$];
  ckb_flit_t exp_rsp[$];
  logic [HalfW-1:0] exp_dati[$];
  int fab_held[3];  // SNP, RSP, DAT in credits held by the fabric model
  int rand_checks = 0;

  always @(posedge clk) begin
    if (rand_on) begin
      logic [3:0] sent;
      logic acq_elig;
      logic rel_elig;
      sent[0] = (wr_acq_valid && wr_acq_ready) || (rd_acq_valid && rd_acq_ready);
      sent[1] = rel_valid && rel_ready;
      sent[2] = dato_valid && dato_ready;
      sent[3] = srsp_valid && srsp_ready;
      if (rel_crd != CrdW'(m_pool[1]))
        fail($sformatf("rel_crd_o %0d, model %0d", rel_crd, m_pool[1]));
      if (dat_crd != CrdW'(m_pool[2]))
        fail($sformatf("dat_crd_o %0d, model %0d", dat_crd, m_pool[2]));
      for (int k = 0; k < 4; k++) begin
        if (sent[k] && m_pool[k] == 0) fail($sformatf("pool %0d sent without a credit", k));
      end
      // class order
      acq_elig = (wr_acq_valid || rd_acq_valid) && m_pool[0] > 0;
      rel_elig = rel_valid && m_pool[1] > 0;
      if (acq_elig && !rel_elig && !sent[0]) fail("eligible acquire flit not sent");
      if (rel_elig && m_rel_run < 8 && !sent[1]) fail("eligible release flit not sent first");
      if (rel_elig && acq_elig && m_rel_run == 8 && !sent[0]) fail("starvation bound missed");
      if (sent[1] && acq_elig) m_rel_run++;
      if (sent[0]) m_rel_run = 0;
      if (m_rel_run > 8) fail("more than 8 release flits ahead of an eligible acquire flit");
      if (wr_acq_valid && wr_acq_ready) begin
        if (rd_acq_valid && m_last_acq == 0) fail("acquire round robin skipped the read engine");
        m_last_acq = 0;
        exp_wr.push_back(wr_acq_flit);
      end
      if (rd_acq_valid && rd_acq_ready) begin
        if (wr_acq_valid && m_last_acq == 1) fail("acquire round robin skipped the write engine");
        m_last_acq = 1;
        exp_rd.push_back(rd_acq_flit);
      end
      if (sent[1]) exp_rel.push_back(rel_flit);
      if (sent[2]) exp_dato.push_back(dato_data);
      if (sent[3]) exp_srsp.push_back(srsp_flit);
      for (int k = 0; k < 4; k++) begin
        m_pool[k] += int'(m_crd_q[k]) - int'(sent[k]);
        m_sent[k] += int'(sent[k]);
      end
      m_crd_q <= {fab_srsp_crd, fab_dato_crd, fab_req_crd[1], fab_req_crd[0]};
      for (int k = 0; k < 4; k++) m_given[k] += int'(m_crd_q[k]);
      // pins
      if (fab_req_valid) begin
        ckb_flit_t got;
        ckb_flit_t want;
        got = fab_req_flit;
        if (fab_req_par != gen_par(fab_req_flit)) fail("REQ parity wrong in random traffic");
        case (got.op)
          OP_RELEASE, OP_WR_LINE: begin
            want = exp_rel.pop_front();
            want.rel_class = 1'b1;
          end
          OP_GET_OWN: want = exp_wr.pop_front();
          default: want = exp_rd.pop_front();
        endcase
        if (got != want) fail($sformatf("REQ flit %h, expected %h", got, want));
      end
      if (fab_dato_valid) begin
        if (fab_dato_data != exp_dato.pop_front()) fail("DAT out order");
      end
      if (fab_srsp_valid) begin
        if (fab_srsp_flit != exp_srsp.pop_front()) fail("SRSP order");
        if (fab_srsp_par != gen_par(fab_srsp_flit)) fail("SRSP parity");
      end
      // inbound delivery
      if (snp_valid && snp_ready) begin
        if (snp_flit != exp_snp.pop_front()) fail("SNP order");
      end
      if (rsp_valid) begin
        ckb_flit_t want_rsp;
        want_rsp = exp_rsp.pop_front();
        if (rsp_flit != want_rsp) fail($sformatf("RSP order: %h, expected %h", rsp_flit, want_rsp));
      end
      if (dati_valid) begin
        if (dati_data != exp_dati.pop_front()) fail("DAT in order");
        if (dati_perr) fail("DAT in parity error on clean data");
      end
      if (fab_snp_crd) fab_held[0]++;
      if (fab_rsp_crd) fab_held[1]++;
      if (fab_dati_crd) fab_held[2]++;
      rand_checks++;
    end
  end

  function automatic ckb_flit_t rand_flit(input ckb_op_e op);
    ckb_flit_t flit = '0;
    flit.op   = op;
    flit.txn  = 8'($urandom());
    flit.addr = {34'($urandom()) ^ {2'b0, 32'($urandom())}, 6'b0};
    if (op == OP_WR_LINE) begin
      flit.mask = {$urandom(), $urandom()};
      flit.domain = 6'($urandom());
      flit.seq = 8'($urandom());
      flit.ordered = 1'($urandom());
    end
    return flit;
  endfunction

  task automatic test_random_traffic(input int cycles, input int credit_pct, input int valid_pct);
    int faults_before;
    int outstanding;
    logic [4:0] took;
    faults_before = fault_log.size();
    for (int k = 0; k < 4; k++) begin
      m_given[k] = 0;
      m_sent[k]  = 0;
    end
    m_pool[0] = dut.acq_crd;
    m_pool[1] = rel_crd;
    m_pool[2] = dat_crd;
    m_pool[3] = dut.srsp_crd;
    m_crd_q = '0;
    m_rel_run = 0;
    // start from the credits the port has granted and not seen used
    fab_held[0] = int'(dut.u_snp_crd.held_q);
    fab_held[1] = int'(dut.u_rsp_crd.held_q);
    fab_held[2] = int'(dut.u_dati_crd.held_q);
    rand_on = 1'b1;
    took = '0;
    for (int c = 0; c < cycles + 200; c++) begin
      logic more;
      more = (c < cycles);
      @(negedge clk);
      // engines: a taken flit is replaced or withdrawn, an untaken one is held
      if (took[0]) rel_valid = 1'b0;
      if (took[1]) wr_acq_valid = 1'b0;
      if (took[2]) rd_acq_valid = 1'b0;
      if (took[3]) dato_valid = 1'b0;
      if (took[4]) srsp_valid = 1'b0;
      if (more && !rel_valid && $urandom_range(0, 99) < valid_pct) begin
        rel_valid = 1'b1;
        rel_flit  = rand_flit($urandom_range(0, 1) ? OP_WR_LINE : OP_RELEASE);
        rel_apar  = odd_par_addr(rel_flit.addr);
      end
      if (more && !wr_acq_valid && $urandom_range(0, 99) < valid_pct) begin
        wr_acq_valid = 1'b1;
        wr_acq_flit  = rand_flit(OP_GET_OWN);
        wr_acq_apar  = odd_par_addr(wr_acq_flit.addr);
      end
      if (more && !rd_acq_valid && $urandom_range(0, 99) < valid_pct) begin
        rd_acq_valid = 1'b1;
        rd_acq_flit  = rand_flit(OP_RD_ONCE);
        rd_acq_apar  = odd_par_addr(rd_acq_flit.addr);
      end
      if (more && !dato_valid && $urandom_range(0, 99) < valid_pct) begin
        dato_valid = 1'b1;
        dato_hdr   = '{rsvd: 6'd0, err: 1'b0, beat: 1'($urandom()), txn: 8'($urandom())};
        dato_data  = {8{$urandom()}};
        dato_par   = gen_par(dato_data);
      end
      if (more && !srsp_valid && $urandom_range(0, 99) < valid_pct) begin
        srsp_valid = 1'b1;
        srsp_flit  = rand_flit(OP_SNP_RSP);
      end
      // fabric: credits up to 64 outstanding, inbound flits on held credits
      fab_req_crd[0] = more && (m_pool[0] + int'(m_crd_q[0]) + 1 <= 64) &&
          ($urandom_range(0, 99) < credit_pct);
      fab_req_crd[1] = more && (m_pool[1] + int'(m_crd_q[1]) + 1 <= 64) &&
          ($urandom_range(0, 99) < credit_pct);
      fab_dato_crd = more && (m_pool[2] + int'(m_crd_q[2]) + 1 <= 64) &&
          ($urandom_range(0, 99) < credit_pct);
      fab_srsp_crd = more && (m_pool[3] + int'(m_crd_q[3]) + 1 <= 64) &&
          ($urandom_range(0, 99) < credit_pct);
      snp_ready = $urandom_range(0, 99) < 60;
      fab_snp_valid = 1'b0;
      fab_rsp_valid = 1'b0;
      fab_dati_valid = 1'b0;
      if (more && fab_held[0] > 0 && $urandom_range(0, 99) < 50) begin
        fab_snp_valid = 1'b1;
        fab_snp_flit  = rand_flit(OP_SNP_INV);
        fab_snp_par   = gen_par(fab_snp_flit);
        exp_snp.push_back(fab_snp_flit);
        fab_held[0]--;
      end
      if (more && fab_held[1] > 0 && $urandom_range(0, 99) < 50) begin
        fab_rsp_valid = 1'b1;
        fab_rsp_flit  = rand_flit(OP_GRANT);
        fab_rsp_par   = gen_par(fab_rsp_flit);
        exp_rsp.push_back(fab_rsp_flit);
        fab_held[1]--;
      end
      if (more && fab_held[2] > 0 && $urandom_range(0, 99) < 50) begin
        fab_dati_valid = 1'b1;
        fab_dati_hdr   = {6'd0, 1'b0, 1'($urandom()), 8'($urandom())};
        fab_dati_hpar  = {odd_par8(fab_dati_hdr[15:8]), odd_par8(fab_dati_hdr[7:0])};
        fab_dati_data  = {8{$urandom()}};
        fab_dati_dpar  = gen_par(fab_dati_data);
        exp_dati.push_back(fab_dati_data);
        fab_held[2]--;
      end
      #0.1;
      took = {
        srsp_valid && srsp_ready,
        dato_valid && dato_ready,
        rd_acq_valid && rd_acq_ready,
        wr_acq_valid && wr_acq_ready,
        rel_valid && rel_ready
      };
    end
    @(negedge clk);
    if (took[0]) rel_valid = 1'b0;
    if (took[1]) wr_acq_valid = 1'b0;
    if (took[2]) rd_acq_valid = 1'b0;
    if (took[3]) dato_valid = 1'b0;
    if (took[4]) srsp_valid = 1'b0;
    snp_ready = 1'b1;
    step(20);
    rand_on = 1'b0;
    fab_req_crd = '0;
    fab_dato_crd = 1'b0;
    fab_srsp_crd = 1'b0;
    outstanding = int'(rel_valid) + int'(wr_acq_valid) + int'(rd_acq_valid) + int'(dato_valid) +
        int'(srsp_valid);
    if (exp_rel.size() + exp_wr.size() + exp_rd.size() + exp_dato.size() + exp_srsp.size() != 0)
      fail("outbound flits taken but never driven");
    if (exp_snp.size() + exp_rsp.size() + exp_dati.size() != 0) fail("inbound flits lost");
    if (fab_held[0] != 8 || fab_held[1] != 16 || fab_held[2] != 16)
      fail($sformatf(
           "fabric holds %0d/%0d/%0d credits after draining, expected 8/16/16",
           fab_held[0],
           fab_held[1],
           fab_held[2]
           ));
    if (fault_log.size() != faults_before) fail("fault during clean random traffic");
    if (m_sent[0] + m_sent[1] < cycles / 4) fail("random traffic sent too few REQ flits");
    $display(
        "random traffic: %0d acquire, %0d release, %0d DAT out, %0d SRSP flits, %0d still valid",
        m_sent[0], m_sent[1], m_sent[2], m_sent[3], outstanding);
    // leave the engines idle again with the handshake kept
    give_credits(4, 4, 4, 4);
    finish_valids();
    step(4);
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset. The port must hold it
  // until the link is up again and credits have come back.
  task automatic test_reset_mid_traffic();
    int prior_snp;
    int sent_at;
    give_credits(10, 10, 10, 10);
    rel_valid = 1'b1;
    rel_flit = make_flit(OP_RELEASE, 5, 40'h5000);
    rel_apar = odd_par_addr(rel_flit.addr);
    wr_acq_valid = 1'b1;
    wr_acq_flit = make_flit(OP_GET_OWN, 6, 40'h6000);
    wr_acq_apar = odd_par_addr(wr_acq_flit.addr);
    fab_snp_valid = 1'b1;
    fab_snp_flit = make_flit(OP_SNP_INV, 7, 40'h7000);
    fab_snp_par = gen_par(fab_snp_flit);
    step();
    fab_snp_valid = 1'b0;
    rst_n = 1'b0;
    #0.1;
    if (fab_req_valid || fab_link_req || rel_ready || wr_acq_ready || snp_valid)
      fail($sformatf(
           "outputs active at once in reset: %b%b%b%b%b",
           fab_req_valid,
           fab_link_req,
           rel_ready,
           wr_acq_ready,
           snp_valid
           ));
    idle_inputs();
    step(3);
    // the fabric sees the request fall and drops its acknowledge
    fab_link_ack = 1'b0;
    rst_n = 1'b1;
    rel_valid = 1'b1;
    rel_flit = make_flit(OP_RELEASE, 8, 40'h8000);
    rel_apar = odd_par_addr(rel_flit.addr);
    #0.1;
    if (rel_ready) fail("request accepted in the first cycle after reset");
    prior_snp = snp_crd_pulses;
    step(4);
    if (rel_crd != 0 || dat_crd != 0) fail("credits survived reset");
    if (!fab_link_req) fail("request not raised after reset");
    fab_link_ack = 1'b1;
    step(30);
    if (snp_crd_pulses != prior_snp + 8) fail("snoop credits not granted after reset");
    if (fab_req_valid) fail("flit sent without credits after reset");
    req_log.delete();
    fab_req_crd[1] = 1'b1;
    step();
    fab_req_crd[1] = 1'b0;
    finish_valids();
    step(2);
    if (req_log.size() != 1 || req_log[0].txn != 8'd8) fail("held request not sent after reset");
  endtask

  initial begin
    idle_inputs();
    link_en = 1'b0;
    fab_link_ack = 1'b0;
    step(5);
    rst_n = 1'b1;
    test_reset_and_link();
    test_credits();
    test_priority();
    test_req_parity();
    test_inbound();
    test_random_traffic(3000, 60, 70);
    test_random_traffic(3000, 95, 95);
    test_protocol();
    test_injection();
    test_link_loss();
    test_last_cycle_before_loss();
    test_read_once_withdrawn();
    test_reset_mid_traffic();
    step(5);
    if (cycle < 500) fail($sformatf("only %0d cycles ran", cycle));
    if (errors == 0) $display("tb_fab: 1 passed, 0 failed");
    else $display("tb_fab: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
