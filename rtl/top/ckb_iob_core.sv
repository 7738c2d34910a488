// Bridge core shared by both variants: front ends, engines, fabric port, safety, registers and controller.
module ckb_iob_core
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW = 6,
    localparam int unsigned StrbW = DataW / 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,

    // AXI4 PER PORT
    input  logic [NumPorts-1:0]          s_awvalid_i,
    output logic [NumPorts-1:0]          s_awready_o,
    input  logic [IdW-1:0]               s_awid_i        [NumPorts],
    input  logic [AddrW-1:0]             s_awaddr_i      [NumPorts],
    input  logic [AxiLenW-1:0]           s_awlen_i       [NumPorts],
    input  logic [2:0]                   s_awsize_i      [NumPorts],
    input  logic [1:0]                   s_awburst_i     [NumPorts],
    input  logic [NumPorts-1:0]          s_awlock_i,
    input  logic [3:0]                   s_awcache_i     [NumPorts],
    input  logic [2:0]                   s_awprot_i      [NumPorts],
    input  logic [3:0]                   s_awqos_i       [NumPorts],
    input  logic [AddrBytes-1:0]         s_awaddr_par_i  [NumPorts],
    input  logic [AxiCtlBytes-1:0]       s_awctl_par_i   [NumPorts],
    input  logic [NumPorts-1:0]          s_wvalid_i,
    output logic [NumPorts-1:0]          s_wready_o,
    input  logic [DataW-1:0]             s_wdata_i       [NumPorts],
    input  logic [StrbW-1:0]             s_wstrb_i       [NumPorts],
    input  logic [NumPorts-1:0]          s_wlast_i,
    input  logic [StrbW-1:0]             s_wdata_par_i   [NumPorts],
    input  logic [StrbW/8-1:0]           s_wstrb_par_i   [NumPorts],
    input  logic [NumPorts-1:0]          s_wlast_par_i,
    output logic [NumPorts-1:0]          s_bvalid_o,
    input  logic [NumPorts-1:0]          s_bready_i,
    output logic [IdW-1:0]               s_bid_o         [NumPorts],
    output logic [1:0]                   s_bresp_o       [NumPorts],
    output logic [1:0]                   s_bpar_o        [NumPorts],
    input  logic [NumPorts-1:0]          s_arvalid_i,
    output logic [NumPorts-1:0]          s_arready_o,
    input  logic [IdW-1:0]               s_arid_i        [NumPorts],
    input  logic [AddrW-1:0]             s_araddr_i      [NumPorts],
    input  logic [AxiLenW-1:0]           s_arlen_i       [NumPorts],
    input  logic [2:0]                   s_arsize_i      [NumPorts],
    input  logic [1:0]                   s_arburst_i     [NumPorts],
    input  logic [NumPorts-1:0]          s_arlock_i,
    input  logic [3:0]                   s_arcache_i     [NumPorts],
    input  logic [2:0]                   s_arprot_i      [NumPorts],
    input  logic [3:0]                   s_arqos_i       [NumPorts],
    input  logic [AddrBytes-1:0]         s_araddr_par_i  [NumPorts],
    input  logic [AxiCtlBytes-1:0]       s_arctl_par_i   [NumPorts],
    output logic [NumPorts-1:0]          s_rvalid_o,
    input  logic [NumPorts-1:0]          s_rready_i,
    output logic [IdW-1:0]               s_rid_o         [NumPorts],
    output logic [DataW-1:0]             s_rdata_o       [NumPorts],
    output logic [1:0]                   s_rresp_o       [NumPorts],
    output logic [NumPorts-1:0]          s_rlast_o,
    output logic [StrbW-1:0]             s_rdata_par_o   [NumPorts],
    output logic [1:0]                   s_rctl_par_o    [NumPorts],

    // APB4
    input  logic [11:0]                  paddr_i,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [31:0]                  pwdata_i,
    input  logic [3:0]                   pstrb_i,
    input  logic [2:0]                   pprot_i,
    output logic                         pready_o,
    output logic [31:0]                  prdata_o,
    output logic                         pslverr_o,

    // FABRIC
    output logic                         fab_req_valid_o,
    output logic [FlitW-1:0]             fab_req_flit_o,
    output logic [FlitBytes-1:0]         fab_req_par_o,
    input  logic [1:0]                   fab_req_crd_i,
    output logic                         fab_dato_valid_o,
    output logic [DatHdrW-1:0]           fab_dato_hdr_o,
    output logic [DatHdrBytes-1:0]       fab_dato_hpar_o,
    output logic [HalfW-1:0]             fab_dato_data_o,
    output logic [HalfBytes-1:0]         fab_dato_dpar_o,
    input  logic                         fab_dato_crd_i,
    output logic                         fab_srsp_valid_o,
    output logic [FlitW-1:0]             fab_srsp_flit_o,
    output logic [FlitBytes-1:0]         fab_srsp_par_o,
    input  logic                         fab_srsp_crd_i,
    input  logic                         fab_snp_valid_i,
    input  logic [FlitW-1:0]             fab_snp_flit_i,
    input  logic [FlitBytes-1:0]         fab_snp_par_i,
    output logic                         fab_snp_crd_o,
    input  logic                         fab_rsp_valid_i,
    input  logic [FlitW-1:0]             fab_rsp_flit_i,
    input  logic [FlitBytes-1:0]         fab_rsp_par_i,
    output logic                         fab_rsp_crd_o,
    input  logic                         fab_dati_valid_i,
    input  logic [DatHdrW-1:0]           fab_dati_hdr_i,
    input  logic [DatHdrBytes-1:0]       fab_dati_hpar_i,
    input  logic [HalfW-1:0]             fab_dati_data_i,
    input  logic [HalfBytes-1:0]         fab_dati_dpar_i,
    output logic                         fab_dati_crd_o,
    output logic                         fab_link_req_o,
    input  logic                         fab_link_ack_i,

    // FAULTS
    output logic                         fault_irq_o,
    output logic                         fault_fatal_o,
    output logic                         fault_event_o,
    output logic [FaultCodeW-1:0]        fault_code_o
);

  localparam int unsigned FeFaults = 6;
  localparam int unsigned NumSrc = FeFaults * NumPorts + 13;
  localparam int unsigned NumInj = NumPorts + 3;
  localparam logic [NumInj-1:0] InjLate = {{NumPorts{1'b1}}, 3'b010};  // front ends, read engine

  // RESET
  logic rst_n;

  ckb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // HANDSHAKE OUTPUTS
  // Gated by the reset pin itself. A flop that saw no falling reset edge, as after a power-up with
  // the reset already low, keeps its value until the first clock edge, so the flops alone cannot
  // hold these low. Once that edge has passed, the internal reset holds them low until release.
  // The reset tree is left out of this gate, because before layout it is an unbuffered net.
  logic [NumPorts-1:0] fe_awready;
  logic [NumPorts-1:0] fe_wready;
  logic [NumPorts-1:0] fe_bvalid;
  logic [NumPorts-1:0] fe_arready;
  logic [NumPorts-1:0] fe_rvalid;
  logic fab_req_valid;
  logic fab_dato_valid;
  logic fab_srsp_valid;
  logic fab_snp_crd;
  logic fab_rsp_crd;
  logic fab_dati_crd;
  logic fab_link_req;
  logic apb_ready;

  assign s_awready_o = fe_awready & {NumPorts{rst_ni}};
  assign s_wready_o = fe_wready & {NumPorts{rst_ni}};
  assign s_bvalid_o = fe_bvalid & {NumPorts{rst_ni}};
  assign s_arready_o = fe_arready & {NumPorts{rst_ni}};
  assign s_rvalid_o = fe_rvalid & {NumPorts{rst_ni}};
  assign fab_req_valid_o = fab_req_valid && rst_ni;
  assign fab_dato_valid_o = fab_dato_valid && rst_ni;
  assign fab_srsp_valid_o = fab_srsp_valid && rst_ni;
  assign fab_snp_crd_o = fab_snp_crd && rst_ni;
  assign fab_rsp_crd_o = fab_rsp_crd && rst_ni;
  assign fab_dati_crd_o = fab_dati_crd && rst_ni;
  assign fab_link_req_o = fab_link_req && rst_ni;
  assign pready_o = apb_ready && rst_ni;

  // CONFIGURATION AND CONTROL
  ckb_port_cfg_t [NumPorts-1:0] shadow_cfg;
  ckb_port_cfg_t [NumPorts-1:0] active_cfg;
  logic [NumPorts-1:0] shadow_written;
  logic [NumPorts-1:0] shadow_taken;
  ckb_glb_cfg_t glb_cfg;
  logic apply_cmd;
  logic flush_cmd;
  logic resume_cmd;
  ckb_state_e state;
  ckb_apply_e apply_status;
  logic [NumPorts-1:0] accept_en;
  logic safe;
  logic flush;
  logic flush_force;
  logic link_en;
  logic link_up;
  logic [NumPorts-1:0] fe_idle;
  logic [NumPorts-1:0] wr_port_idle;
  logic [NumPorts-1:0] rd_port_idle;
  logic wr_flush_done;
  logic rd_flush_done;
  logic [NumDom-1:0] dom_failed;
  logic [NumDom-1:0] dom_fail_clr;
  ckb_dmode_e [NumPorts-1:0] dmode;
  logic [3:0] port_weight[NumPorts];

  // SAFETY
  ckb_fault_t [NumSrc-1:0] faults;
  ckb_fault_t [NumPorts-1:0][FeFaults-1:0] fe_fault;
  ckb_fault_t [3:0] wr_fault;
  ckb_fault_t [1:0] rd_fault;
  ckb_fault_t [5:0] fab_fault;
  ckb_fault_t ctrl_fault;
  logic [NumFaultCodes-1:0] fault_clr;
  logic [NumFaultCodes-1:0] fault_promote;
  logic [NumFaultCodes-1:0] fault_irq_en;
  logic [NumFaultCodes-1:0] fault_status;
  ckb_fault_t fault_first;
  logic inj_arm;
  ckb_inj_point_e inj_point;
  logic [8:0] inj_bit;
  logic inj_armed;
  ckb_inj_t inj;
  logic [NumInj-1:0] inj_fire;
  logic tick;
  logic fatal;
  logic forced_end;
  ckb_obs_t obs_wrline;
  ckb_obs_t obs_wack;
  ckb_obs_t obs_b;
  ckb_merge_obs_t obs_merge;

  // ENGINE TRAFFIC
  logic [NumPorts-1:0] fe_wline_valid;
  logic [NumPorts-1:0] fe_wline_ready;
  ckb_wline_t [NumPorts-1:0] fe_wline;
  logic [NumPorts-1:0] fe_rline_valid;
  logic [NumPorts-1:0] fe_rline_ready;
  ckb_rline_t [NumPorts-1:0] fe_rline;
  logic wline_valid;
  logic wline_ready;
  ckb_wline_t wline;
  logic rline_valid;
  logic rline_ready;
  ckb_rline_t rline;

  logic [NumPorts-1:0] b_valid;
  logic [NumPorts-1:0] b_ready;
  logic [AxiIdW-1:0] b_id[NumPorts];
  ckb_resp_e b_resp[NumPorts];
  logic [NumPorts-1:0] r_valid;
  logic [NumPorts-1:0] r_ready;
  logic [AxiIdW-1:0] r_id[NumPorts];
  logic [HalfW-1:0] r_data[NumPorts];
  logic [HalfBytes-1:0] r_par[NumPorts];
  ckb_resp_e r_resp[NumPorts];
  logic [NumPorts-1:0] r_last;
  logic [NumPorts-1:0] r_upper;
  logic [NumPorts-1:0] r_end;
  logic [NumPorts-1:0] wr_trk_skip;
  logic [NumPorts-1:0] wr_trk_free;

  logic wr_acq_valid;
  logic wr_acq_ready;
  ckb_flit_t wr_acq_flit;
  logic [AddrBytes-1:0] wr_acq_apar;
  logic rd_acq_valid;
  logic rd_acq_ready;
  ckb_flit_t rd_acq_flit;
  logic [AddrBytes-1:0] rd_acq_apar;
  logic rel_valid;
  logic rel_ready;
  ckb_flit_t rel_flit;
  logic [AddrBytes-1:0] rel_apar;
  logic dato_valid;
  logic dato_ready;
  ckb_dat_hdr_t dato_hdr;
  logic [HalfW-1:0] dato_data;
  logic [HalfBytes-1:0] dato_par;
  logic srsp_valid;
  logic srsp_ready;
  ckb_flit_t srsp_flit;
  logic [CrdW-1:0] rel_crd;
  logic [CrdW-1:0] dat_crd;
  logic rsp_valid;
  ckb_flit_t rsp_flit;
  logic snp_valid;
  logic snp_ready;
  ckb_flit_t snp_flit;
  logic dati_valid;
  ckb_dat_hdr_t dati_hdr;
  logic [HalfW-1:0] dati_data;
  logic [HalfBytes-1:0] dati_par;
  logic dati_perr;

  // FRONT-END INJECTION
  // Ports take the flip in index order, so only the lowest port with a transfer at the armed point
  // fires. A port's fire is registered before the safety unit disarms, so the ports see the flip
  // disarmed in the cycle after any port fires, to keep a second port from taking it.
  ckb_inj_t fe_inj;
  logic [NumPorts-1:0] fe_inj_want;
  logic [NumPorts-1:0] fe_inj_yield;
  logic fe_inj_fired;

  assign fe_inj_fired = (inj_fire[3+:NumPorts] != '0);

  always_comb begin
    fe_inj = inj;
    fe_inj.armed = inj.armed && !fe_inj_fired;
  end

  // ENGINE INJECTION
  // Each engine keeps its flip spent until it sees the flip disarmed. A new arm can be written in
  // the cycle after a fire, so each engine sees the flip disarmed in the cycle after its own fire,
  // to clear that flag before the new arm reaches it.
  ckb_inj_t wr_inj;
  ckb_inj_t rd_inj;
  logic wr_inj_fired_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_inj_fired_q <= 1'b0;
    end else begin
      wr_inj_fired_q <= inj_fire[0];
    end
  end

  always_comb begin
    wr_inj = inj;
    wr_inj.armed = inj.armed && !wr_inj_fired_q;
    rd_inj = inj;
    rd_inj.armed = inj.armed && !inj_fire[1];
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_inj_yield
    assign fe_inj_yield[p] = ((fe_inj_want & ((NumPorts'(1) << p) - NumPorts'(1))) != '0);
  end

  // FRONT ENDS
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ckb_fe #(
        .DataW  (DataW),
        .IdW    (IdW),
        .PortIdx(p)
    ) u_fe (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .awvalid_i    (s_awvalid_i[p]),
        .awready_o    (fe_awready[p]),
        .awid_i       (s_awid_i[p]),
        .awaddr_i     (s_awaddr_i[p]),
        .awlen_i      (s_awlen_i[p]),
        .awsize_i     (s_awsize_i[p]),
        .awburst_i    (s_awburst_i[p]),
        .awlock_i     (s_awlock_i[p]),
        .awcache_i    (s_awcache_i[p]),
        .awprot_i     (s_awprot_i[p]),
        .awqos_i      (s_awqos_i[p]),
        .awaddr_par_i (s_awaddr_par_i[p]),
        .awctl_par_i  (s_awctl_par_i[p]),
        .wvalid_i     (s_wvalid_i[p]),
        .wready_o     (fe_wready[p]),
        .wdata_i      (s_wdata_i[p]),
        .wstrb_i      (s_wstrb_i[p]),
        .wlast_i      (s_wlast_i[p]),
        .wdata_par_i  (s_wdata_par_i[p]),
        .wstrb_par_i  (s_wstrb_par_i[p]),
        .wlast_par_i  (s_wlast_par_i[p]),
        .bvalid_o     (fe_bvalid[p]),
        .bready_i     (s_bready_i[p]),
        .bid_o        (s_bid_o[p]),
        .bresp_o      (s_bresp_o[p]),
        .bpar_o       (s_bpar_o[p]),
        .arvalid_i    (s_arvalid_i[p]),
        .arready_o    (fe_arready[p]),
        .arid_i       (s_arid_i[p]),
        .araddr_i     (s_araddr_i[p]),
        .arlen_i      (s_arlen_i[p]),
        .arsize_i     (s_arsize_i[p]),
        .arburst_i    (s_arburst_i[p]),
        .arlock_i     (s_arlock_i[p]),
        .arcache_i    (s_arcache_i[p]),
        .arprot_i     (s_arprot_i[p]),
        .arqos_i      (s_arqos_i[p]),
        .araddr_par_i (s_araddr_par_i[p]),
        .arctl_par_i  (s_arctl_par_i[p]),
        .rvalid_o     (fe_rvalid[p]),
        .rready_i     (s_rready_i[p]),
        .rid_o        (s_rid_o[p]),
        .rdata_o      (s_rdata_o[p]),
        .rresp_o      (s_rresp_o[p]),
        .rlast_o      (s_rlast_o[p]),
        .rdata_par_o  (s_rdata_par_o[p]),
        .rctl_par_o   (s_rctl_par_o[p]),
        .cfg_i        (active_cfg[p]),
        .accept_en_i  (accept_en[p]),
        .safe_i       (safe),
        .idle_o       (fe_idle[p]),
        .wline_valid_o(fe_wline_valid[p]),
        .wline_ready_i(fe_wline_ready[p]),
        .wline_o      (fe_wline[p]),
        .rline_valid_o(fe_rline_valid[p]),
        .rline_ready_i(fe_rline_ready[p]),
        .rline_o      (fe_rline[p]),
        .b_valid_i    (b_valid[p]),
        .b_ready_o    (b_ready[p]),
        .b_id_i       (b_id[p]),
        .b_resp_i     (b_resp[p]),
        .r_valid_i    (r_valid[p]),
        .r_ready_o    (r_ready[p]),
        .r_id_i       (r_id[p]),
        .r_data_i     (r_data[p]),
        .r_par_i      (r_par[p]),
        .r_resp_i     (r_resp[p]),
        .r_last_i     (r_last[p]),
        .r_upper_i    (r_upper[p]),
        .fault_o      (fe_fault[p]),
        .inj_i        (fe_inj),
        .inj_yield_i  (fe_inj_yield[p]),
        .inj_want_o   (fe_inj_want[p]),
        .inj_fire_o   (inj_fire[3+p])
    );

    assign dmode[p] = active_cfg[p].dmode;
    assign port_weight[p] = active_cfg[p].qos.weight;
  end

  // PORT MERGE
  if (NumPorts == 1) begin : g_single
    assign wline_valid = fe_wline_valid[0];
    assign fe_wline_ready[0] = wline_ready;
    assign wline = fe_wline[0];
    assign rline_valid = fe_rline_valid[0];
    assign fe_rline_ready[0] = rline_ready;
    assign rline = fe_rline[0];

    // Tracker and piece events serve the caps of the port arbiter only
    logic unused_cap_events;
    assign unused_cap_events = ^{wr_trk_skip, wr_trk_free, r_end};
  end else begin : g_multi
    ckb_qos_t [NumPorts-1:0] qos;

    for (genvar p = 0; p < NumPorts; p++) begin : g_qos
      assign qos[p] = active_cfg[p].qos;
    end

    ckb_port_arb #(
        .NumPorts(NumPorts)
    ) u_port_arb (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .qos_i           (qos),
        .flush_i         (flush),
        .fe_wline_valid_i(fe_wline_valid),
        .fe_wline_ready_o(fe_wline_ready),
        .fe_wline_i      (fe_wline),
        .wline_valid_o   (wline_valid),
        .wline_ready_i   (wline_ready),
        .wline_o         (wline),
        .wr_trk_skip_i   (wr_trk_skip),
        .wr_trk_free_i   (wr_trk_free),
        .b_done_i        (s_bvalid_o & s_bready_i),
        .fe_rline_valid_i(fe_rline_valid),
        .fe_rline_ready_o(fe_rline_ready),
        .fe_rline_i      (fe_rline),
        .rline_valid_o   (rline_valid),
        .rline_ready_i   (rline_ready),
        .rline_o         (rline),
        .r_take_i        (r_valid & r_ready),
        .r_take_end_i    (r_end),
        .r_done_i        (s_rvalid_o & s_rready_i),
        .r_done_last_i   (s_rlast_o)
    );
  end

  // WRITE ENGINE
  ckb_wr #(
      .NumPorts(NumPorts)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wline_valid_i  (wline_valid),
      .wline_ready_o  (wline_ready),
      .wline_i        (wline),
      .b_valid_o      (b_valid),
      .b_ready_i      (b_ready),
      .b_id_o         (b_id),
      .b_resp_o       (b_resp),
      .acq_valid_o    (wr_acq_valid),
      .acq_ready_i    (wr_acq_ready),
      .acq_flit_o     (wr_acq_flit),
      .acq_apar_o     (wr_acq_apar),
      .rel_valid_o    (rel_valid),
      .rel_ready_i    (rel_ready),
      .rel_flit_o     (rel_flit),
      .rel_apar_o     (rel_apar),
      .dato_valid_o   (dato_valid),
      .dato_ready_i   (dato_ready),
      .dato_hdr_o     (dato_hdr),
      .dato_data_o    (dato_data),
      .dato_par_o     (dato_par),
      .rel_crd_i      (rel_crd),
      .dat_crd_i      (dat_crd),
      .rsp_valid_i    (rsp_valid),
      .rsp_flit_i     (rsp_flit),
      .snp_valid_i    (snp_valid),
      .snp_ready_o    (snp_ready),
      .snp_flit_i     (snp_flit),
      .srsp_valid_o   (srsp_valid),
      .srsp_ready_i   (srsp_ready),
      .srsp_flit_o    (srsp_flit),
      .dmode_i        (dmode),
      .weight_i       (port_weight),
      .retry_max_i    (glb_cfg.retry_max),
      .link_up_i      (link_up),
      .flush_i        (flush),
      .flush_force_i  (flush_force),
      .flush_done_o   (wr_flush_done),
      .port_idle_o    (wr_port_idle),
      .trk_skip_o     (wr_trk_skip),
      .trk_free_o     (wr_trk_free),
      .dom_failed_o   (dom_failed),
      .dom_fail_clr_i (dom_fail_clr),
      .tick_i         (tick),
      .timeout_limit_i(glb_cfg.timeout_limit),
      .fault_o        (wr_fault),
      .inj_i          (wr_inj),
      .inj_fire_o     (inj_fire[0]),
      .obs_b_o        (obs_b),
      .obs_merge_o    (obs_merge)
  );

  // READ ENGINE
  ckb_rd #(
      .NumPorts(NumPorts)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rline_valid_i  (rline_valid),
      .rline_ready_o  (rline_ready),
      .rline_i        (rline),
      .r_valid_o      (r_valid),
      .r_ready_i      (r_ready),
      .r_id_o         (r_id),
      .r_data_o       (r_data),
      .r_par_o        (r_par),
      .r_resp_o       (r_resp),
      .r_last_o       (r_last),
      .r_upper_o      (r_upper),
      .r_end_o        (r_end),
      .acq_valid_o    (rd_acq_valid),
      .acq_ready_i    (rd_acq_ready),
      .acq_flit_o     (rd_acq_flit),
      .acq_apar_o     (rd_acq_apar),
      .dati_valid_i   (dati_valid),
      .dati_hdr_i     (dati_hdr),
      .dati_data_i    (dati_data),
      .dati_par_i     (dati_par),
      .dati_perr_i    (dati_perr),
      .flush_i        (flush),
      .flush_force_i  (flush_force),
      .flush_done_o   (rd_flush_done),
      .port_idle_o    (rd_port_idle),
      .link_up_i      (link_up),
      .tick_i         (tick),
      .timeout_limit_i(glb_cfg.timeout_limit),
      .fault_o        (rd_fault),
      .inj_i          (rd_inj),
      .inj_fire_o     (inj_fire[1])
  );

  // FABRIC PORT
  ckb_fab u_fab (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .fab_req_valid_o (fab_req_valid),
      .fab_req_flit_o  (fab_req_flit_o),
      .fab_req_par_o   (fab_req_par_o),
      .fab_req_crd_i   (fab_req_crd_i),
      .fab_dato_valid_o(fab_dato_valid),
      .fab_dato_hdr_o  (fab_dato_hdr_o),
      .fab_dato_hpar_o (fab_dato_hpar_o),
      .fab_dato_data_o (fab_dato_data_o),
      .fab_dato_dpar_o (fab_dato_dpar_o),
      .fab_dato_crd_i  (fab_dato_crd_i),
      .fab_srsp_valid_o(fab_srsp_valid),
      .fab_srsp_flit_o (fab_srsp_flit_o),
      .fab_srsp_par_o  (fab_srsp_par_o),
      .fab_srsp_crd_i  (fab_srsp_crd_i),
      .fab_snp_valid_i (fab_snp_valid_i),
      .fab_snp_flit_i  (fab_snp_flit_i),
      .fab_snp_par_i   (fab_snp_par_i),
      .fab_snp_crd_o   (fab_snp_crd),
      .fab_rsp_valid_i (fab_rsp_valid_i),
      .fab_rsp_flit_i  (fab_rsp_flit_i),
      .fab_rsp_par_i   (fab_rsp_par_i),
      .fab_rsp_crd_o   (fab_rsp_crd),
      .fab_dati_valid_i(fab_dati_valid_i),
      .fab_dati_hdr_i  (fab_dati_hdr_i),
      .fab_dati_hpar_i (fab_dati_hpar_i),
      .fab_dati_data_i (fab_dati_data_i),
      .fab_dati_dpar_i (fab_dati_dpar_i),
      .fab_dati_crd_o  (fab_dati_crd),
      .fab_link_req_o  (fab_link_req),
      .fab_link_ack_i  (fab_link_ack_i),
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
      .fault_o         (fab_fault),
      .inj_i           (inj),
      .inj_fire_o      (inj_fire[2]),
      .obs_wrline_o    (obs_wrline),
      .obs_wack_o      (obs_wack)
  );

  // SAFETY UNIT
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned f = 0; f < FeFaults; f++) begin
        faults[p*FeFaults+f] = fe_fault[p][f];
      end
    end
    for (int unsigned f = 0; f < 4; f++) begin
      faults[FeFaults*NumPorts+f] = wr_fault[f];
    end
    for (int unsigned f = 0; f < 2; f++) begin
      faults[FeFaults*NumPorts+4+f] = rd_fault[f];
    end
    for (int unsigned f = 0; f < 6; f++) begin
      faults[FeFaults*NumPorts+6+f] = fab_fault[f];
    end
    faults[FeFaults*NumPorts+12] = ctrl_fault;
  end

  // A burst ended by a forced flush is answered without its write-acks, so the watchdog's B check
  // must not see it
  ckb_obs_t obs_b_checked;

  always_comb begin
    obs_b_checked = obs_b;
    obs_b_checked.valid = obs_b.valid && !flush_force;
  end

  ckb_safety #(
      .NumSrc (NumSrc),
      .NumInj (NumInj),
      .InjLate(InjLate)
  ) u_safety (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .fault_i      (faults),
      .obs_wrline_i (obs_wrline),
      .obs_wack_i   (obs_wack),
      .obs_b_i      (obs_b_checked),
      .obs_merge_i  (obs_merge),
      .glb_cfg_i    (glb_cfg),
      .status_clr_i (fault_clr),
      .promote_i    (fault_promote),
      .irq_en_i     (fault_irq_en),
      .inj_arm_i    (inj_arm),
      .inj_point_i  (inj_point),
      .inj_bit_i    (inj_bit),
      .status_o     (fault_status),
      .first_o      (fault_first),
      .inj_armed_o  (inj_armed),
      .inj_o        (inj),
      .inj_fire_i   (inj_fire),
      .tick_o       (tick),
      .fatal_o      (fatal),
      .forced_end_o (forced_end),
      .fault_irq_o  (fault_irq_o),
      .fault_fatal_o(fault_fatal_o),
      .fault_event_o(fault_event_o),
      .fault_code_o (fault_code_o)
  );

  // REGISTERS
  // A flush that reached its limit stays forced until reset, as a lost message does
  logic forced_end_seen;

  assign forced_end_seen = forced_end || flush_force;

  ckb_regs #(
      .NumPorts(NumPorts)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (apb_ready),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .shadow_cfg_o    (shadow_cfg),
      .shadow_written_o(shadow_written),
      .shadow_taken_i  (shadow_taken),
      .active_cfg_i    (active_cfg),
      .glb_cfg_o       (glb_cfg),
      .apply_o         (apply_cmd),
      .flush_o         (flush_cmd),
      .resume_o        (resume_cmd),
      .dom_fail_clr_o  (dom_fail_clr),
      .state_i         (state),
      .apply_status_i  (apply_status),
      .link_up_i       (link_up),
      .forced_end_i    (forced_end_seen),
      .dom_failed_i    (dom_failed),
      .fault_clr_o     (fault_clr),
      .fault_promote_o (fault_promote),
      .fault_irq_en_o  (fault_irq_en),
      .inj_arm_o       (inj_arm),
      .inj_point_o     (inj_point),
      .inj_bit_o       (inj_bit),
      .fault_status_i  (fault_status),
      .fault_first_i   (fault_first),
      .inj_armed_i     (inj_armed)
  );

  // CONTROLLER
  ckb_ctrl #(
      .NumPorts(NumPorts)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .shadow_cfg_i    (shadow_cfg),
      .shadow_written_i(shadow_written),
      .shadow_taken_o  (shadow_taken),
      .glb_cfg_i       (glb_cfg),
      .apply_i         (apply_cmd),
      .flush_i         (flush_cmd),
      .resume_i        (resume_cmd),
      .state_o         (state),
      .apply_status_o  (apply_status),
      .active_cfg_o    (active_cfg),
      .accept_en_o     (accept_en),
      .safe_o          (safe),
      .flush_o         (flush),
      .flush_force_o   (flush_force),
      .fe_idle_i       (fe_idle),
      .wr_port_idle_i  (wr_port_idle),
      .rd_port_idle_i  (rd_port_idle),
      .wr_flush_done_i (wr_flush_done),
      .rd_flush_done_i (rd_flush_done),
      .link_en_o       (link_en),
      .link_up_i       (link_up),
      .fatal_i         (fatal),
      .forced_end_i    (forced_end),
      .fault_o         (ctrl_fault)
  );

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_no_accept_in_reset, !rst_n |-> (s_awready_o == '0) && (s_arready_o == '0), clk_i,
              1'b1)
  `CKB_ASSERT(a_one_port_fire, $onehot0(inj_fire[3+:NumPorts]), clk_i, rst_n)
  `CKB_ASSERT(a_no_fire_after_fire, fe_inj_fired |=> !fe_inj_fired, clk_i, rst_n)
  `CKB_ASSERT(a_wr_fire_once, inj_fire[0] |=> !inj_fire[0], clk_i, rst_n)
  `CKB_ASSERT(a_rd_fire_once, inj_fire[1] |=> !inj_fire[1], clk_i, rst_n)

endmodule
