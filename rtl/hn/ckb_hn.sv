// Directory home node for up to 16 agents, with a snoop filter, memory port and queued locks.
module ckb_hn
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_regs_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,

    // AGENT REQ
    input  logic [NumAgents-1:0]                      agent_req_valid_i,
    input  logic [NumAgents-1:0][        FlitW-1:0]   agent_req_flit_i,
    input  logic [NumAgents-1:0][    FlitBytes-1:0]   agent_req_par_i,
    output logic [NumAgents-1:0][                1:0] agent_req_crd_o,

    // AGENT DAT IN
    input  logic [NumAgents-1:0]                      agent_dati_valid_i,
    input  logic [NumAgents-1:0][      DatHdrW-1:0]   agent_dati_hdr_i,
    input  logic [NumAgents-1:0][  DatHdrBytes-1:0]   agent_dati_hpar_i,
    input  logic [NumAgents-1:0][        HalfW-1:0]   agent_dati_data_i,
    input  logic [NumAgents-1:0][    FlitBytes-1:0]   agent_dati_dpar_i,
    output logic [NumAgents-1:0]                      agent_dati_crd_o,

    // AGENT SRSP
    input  logic [NumAgents-1:0]                      agent_srsp_valid_i,
    input  logic [NumAgents-1:0][        FlitW-1:0]   agent_srsp_flit_i,
    input  logic [NumAgents-1:0][    FlitBytes-1:0]   agent_srsp_par_i,
    output logic [NumAgents-1:0]                      agent_srsp_crd_o,

    // AGENT SNP
    output logic [NumAgents-1:0]                      agent_snp_valid_o,
    output logic [NumAgents-1:0][        FlitW-1:0]   agent_snp_flit_o,
    output logic [NumAgents-1:0][    FlitBytes-1:0]   agent_snp_par_o,
    input  logic [NumAgents-1:0]                      agent_snp_crd_i,

    // AGENT RSP
    output logic [NumAgents-1:0]                      agent_rsp_valid_o,
    output logic [NumAgents-1:0][        FlitW-1:0]   agent_rsp_flit_o,
    output logic [NumAgents-1:0][    FlitBytes-1:0]   agent_rsp_par_o,
    input  logic [NumAgents-1:0]                      agent_rsp_crd_i,

    // AGENT DAT OUT
    output logic [NumAgents-1:0]                      agent_dato_valid_o,
    output logic [NumAgents-1:0][      DatHdrW-1:0]   agent_dato_hdr_o,
    output logic [NumAgents-1:0][  DatHdrBytes-1:0]   agent_dato_hpar_o,
    output logic [NumAgents-1:0][        HalfW-1:0]   agent_dato_data_o,
    output logic [NumAgents-1:0][    FlitBytes-1:0]   agent_dato_dpar_o,
    input  logic [NumAgents-1:0]                      agent_dato_crd_i,

    // AGENT LINK
    input  logic [NumAgents-1:0]                      agent_link_req_i,
    output logic [NumAgents-1:0]                      agent_link_ack_o,

    // MEMORY AW
    output logic                                      m_awvalid_o,
    input  logic                                      m_awready_i,
    output logic [           MemIdW-1:0]              m_awid_o,
    output logic [            AddrW-1:0]              m_awaddr_o,
    output logic [          AxiLenW-1:0]              m_awlen_o,
    output logic [                  2:0]              m_awsize_o,
    output logic [                  1:0]              m_awburst_o,
    output logic                                      m_awlock_o,
    output logic [                  3:0]              m_awcache_o,
    output logic [                  2:0]              m_awprot_o,
    output logic [                  3:0]              m_awqos_o,
    output logic [        AddrBytes-1:0]              m_awaddr_par_o,
    output logic [      AxiCtlBytes-1:0]              m_awctl_par_o,

    // MEMORY W
    output logic                                      m_wvalid_o,
    input  logic                                      m_wready_i,
    output logic [            HalfW-1:0]              m_wdata_o,
    output logic [        HalfBytes-1:0]              m_wstrb_o,
    output logic                                      m_wlast_o,
    output logic [        HalfBytes-1:0]              m_wdata_par_o,
    output logic [                  3:0]              m_wstrb_par_o,
    output logic                                      m_wlast_par_o,

    // MEMORY B
    input  logic                                      m_bvalid_i,
    output logic                                      m_bready_o,
    input  logic [           MemIdW-1:0]              m_bid_i,
    input  logic [                  1:0]              m_bresp_i,
    input  logic [                  1:0]              m_bpar_i,

    // MEMORY AR
    output logic                                      m_arvalid_o,
    input  logic                                      m_arready_i,
    output logic [           MemIdW-1:0]              m_arid_o,
    output logic [            AddrW-1:0]              m_araddr_o,
    output logic [          AxiLenW-1:0]              m_arlen_o,
    output logic [                  2:0]              m_arsize_o,
    output logic [                  1:0]              m_arburst_o,
    output logic                                      m_arlock_o,
    output logic [                  3:0]              m_arcache_o,
    output logic [                  2:0]              m_arprot_o,
    output logic [                  3:0]              m_arqos_o,
    output logic [        AddrBytes-1:0]              m_araddr_par_o,
    output logic [      AxiCtlBytes-1:0]              m_arctl_par_o,

    // MEMORY R
    input  logic                                      m_rvalid_i,
    output logic                                      m_rready_o,
    input  logic [           MemIdW-1:0]              m_rid_i,
    input  logic [            HalfW-1:0]              m_rdata_i,
    input  logic [                  1:0]              m_rresp_i,
    input  logic                                      m_rlast_i,
    input  logic [        HalfBytes-1:0]              m_rdata_par_i,
    input  logic [                  1:0]              m_rctl_par_i,

    // APB4
    input  logic [                 11:0]              paddr_i,
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  logic [                 31:0]              pwdata_i,
    input  logic [                  3:0]              pstrb_i,
    input  logic [                  2:0]              pprot_i,
    output logic                                      pready_o,
    output logic [                 31:0]              prdata_o,
    output logic                                      pslverr_o,

    // FAULTS
    output logic                                      fault_irq_o,
    output logic                                      fault_fatal_o,
    output logic                                      fault_event_o,
    output logic [     HnFaultCodeW-1:0]              fault_code_o
);

  // RESET
  logic rst_n;

  ckb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERNAL SIGNALS
  // ports
  logic [NumAgents-1:0] port_up;
  logic [NumAgents-1:0] port_down;
  logic [NumAgents-1:0] take_down;
  logic [NumAgents-1:0] down_done;
  logic [NumAgents-1:0][1:0] req_crd;
  logic [NumAgents-1:0] dati_crd;
  logic [NumAgents-1:0] srsp_crd;
  logic [NumAgents-1:0] snp_valid;
  logic [NumAgents-1:0] rsp_valid;
  logic [NumAgents-1:0] dato_valid;
  logic [NumAgents-1:0] link_ack;

  logic [NumAgents-1:0] acq_valid;
  ckb_hn_req_t [NumAgents-1:0] acq;
  logic [NumAgents-1:0] acq_ready;
  logic [NumAgents-1:0] rel_valid;
  ckb_hn_req_t [NumAgents-1:0] rel;
  logic [NumAgents-1:0] rel_ready;
  logic [WrEntW-1:0] rel_entry;
  logic [NumAgents-1:0] lock_valid;
  ckb_hn_lock_msg_t [NumAgents-1:0] lock;
  logic [NumAgents-1:0] lock_ready;
  logic [NumAgents-1:0] srsp_valid;
  ckb_hn_srsp_t [NumAgents-1:0] srsp;
  logic [NumAgents-1:0] wdata_valid;
  ckb_hn_wbeat_t [NumAgents-1:0] wdata;
  ckb_hn_fault_t [NumAgents-1:0] port_fault;
  logic [NumAgents-1:0] port_inj_fire;

  // outbound requests per agent
  logic [NumAgents-1:0] snp_req_valid;
  logic [NumAgents-1:0] snp_req_ready;
  logic [NumAgents-1:0] snp_room;
  logic [NumAgents-1:0][NumRspSrc-1:0] rsp_req_valid;
  ckb_hn_rsp_t [NumAgents-1:0][NumRspSrc-1:0] rsp_req;
  logic [NumAgents-1:0][NumRspSrc-1:0] rsp_req_ready;
  logic [NumAgents-1:0] grant_sent;
  logic [NumAgents-1:0] rsp_stall;
  logic [NumAgents-1:0] rsp_wait;
  logic [NumAgents-1:0] dato_req_valid;
  logic [NumAgents-1:0] dato_req_ready;
  logic [NumAgents-1:0] dato_rsv;
  logic [NumAgents-1:0] dato_room;
  logic [NumReqTrk-1:0] dato_wait;

  // scheduler
  logic adm_acq_valid;
  ckb_hn_req_t adm_acq;
  logic adm_rel_valid;
  ckb_hn_req_t adm_rel;
  logic [WrEntW-1:0] adm_rel_entry;
  logic lock_msg_valid;
  ckb_hn_lock_msg_t lock_msg;
  logic lock_msg_ready;
  ckb_hn_fault_t arb_fault;

  // transaction table
  logic [ReqTrkW:0] trk_free;
  logic [NumAgents-1:0][ReqTrkW:0] trk_count;
  logic wr_free;
  logic [WrEntW-1:0] wr_free_entry;
  logic [NumAgents-1:0][WrEntW:0] wr_count;
  logic sf_req_valid;
  ckb_hn_sf_req_t sf_req;
  logic sf_req_ready;
  logic sf_rsp_valid;
  ckb_hn_sf_rsp_t sf_rsp;
  ckb_hn_way_hold_t [NumReqTrk-1:0] way_hold;
  logic trk_snp_valid;
  logic [AgentW-1:0] trk_snp_agent;
  ckb_hn_snp_t trk_snp;
  logic [NumAgents-1:0] trk_rsp_valid;
  ckb_hn_rsp_t [NumAgents-1:0] trk_rsp;
  logic [NumAgents-1:0] trk_rsp_ready;
  logic mrd_valid;
  ckb_hn_mem_rd_t mrd;
  logic mrd_ready;
  logic mrd_done_valid;
  logic [ReqTrkW-1:0] mrd_done_trk;
  logic mwr_valid;
  ckb_hn_mem_wr_t mwr;
  logic mwr_ready;
  logic mwr_done_valid;
  ckb_hn_mem_wdone_t mwr_done;
  logic [NumAgents-1:0] trk_drained;
  ckb_hn_fault_t trk_fault;
  logic stale_event;
  logic refuse_event;
  logic rel_room;

  // snoop filter
  logic [NumAgents-1:0] walk_done;
  logic init_done;
  ckb_hn_fault_t sf_fault;
  logic sf_inj_fire;
  logic evict_event;

  // memory port
  logic wbuf_valid;
  ckb_hn_wbeat_t wbuf;
  logic mem_dato_valid;
  logic [AgentW-1:0] mem_dato_agent;
  ckb_hn_beat_t mem_dato;
  ckb_hn_fault_t mem_fault;
  logic mem_inj_fire;
  logic mem_awvalid;
  logic mem_wvalid;
  logic mem_bready;
  logic mem_arvalid;
  logic mem_rready;

  // lock unit
  logic [NumAgents-1:0] lock_rsp_valid;
  ckb_hn_rsp_t [NumAgents-1:0] lock_rsp;
  logic [NumAgents-1:0] lock_rsp_ready;
  logic [NumAgents-1:0] lock_done;
  ckb_hn_fault_t lock_fault;
  logic lgrant_event;
  logic lock_err_event;

  // safety and registers
  ckb_hn_cfg_t cfg;
  logic [NumAgents-1:0][ReqTrkW:0] trk_cap_next;
  logic [NumAgents-1:0][WrEntW:0] wr_cap_next;
  logic [NumAgents-1:0] offline;
  logic tick;
  ckb_hn_inj_t inj;
  ckb_hn_log_ctl_t log_ctl;
  ckb_hn_log_stat_t log_stat;
  logic apb_ready;

  // AGENT PORTS
  for (genvar a = 0; a < NumAgents; a++) begin : g_port
    ckb_hn_port #(
        .Agent(a)
    ) u_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .agent_req_valid_i (agent_req_valid_i[a]),
        .agent_req_flit_i  (agent_req_flit_i[a]),
        .agent_req_par_i   (agent_req_par_i[a]),
        .agent_req_crd_o   (req_crd[a]),
        .agent_dati_valid_i(agent_dati_valid_i[a]),
        .agent_dati_hdr_i  (agent_dati_hdr_i[a]),
        .agent_dati_hpar_i (agent_dati_hpar_i[a]),
        .agent_dati_data_i (agent_dati_data_i[a]),
        .agent_dati_dpar_i (agent_dati_dpar_i[a]),
        .agent_dati_crd_o  (dati_crd[a]),
        .agent_srsp_valid_i(agent_srsp_valid_i[a]),
        .agent_srsp_flit_i (agent_srsp_flit_i[a]),
        .agent_srsp_par_i  (agent_srsp_par_i[a]),
        .agent_srsp_crd_o  (srsp_crd[a]),
        .agent_snp_valid_o (snp_valid[a]),
        .agent_snp_flit_o  (agent_snp_flit_o[a]),
        .agent_snp_par_o   (agent_snp_par_o[a]),
        .agent_snp_crd_i   (agent_snp_crd_i[a]),
        .agent_rsp_valid_o (rsp_valid[a]),
        .agent_rsp_flit_o  (agent_rsp_flit_o[a]),
        .agent_rsp_par_o   (agent_rsp_par_o[a]),
        .agent_rsp_crd_i   (agent_rsp_crd_i[a]),
        .agent_dato_valid_o(dato_valid[a]),
        .agent_dato_hdr_o  (agent_dato_hdr_o[a]),
        .agent_dato_hpar_o (agent_dato_hpar_o[a]),
        .agent_dato_data_o (agent_dato_data_o[a]),
        .agent_dato_dpar_o (agent_dato_dpar_o[a]),
        .agent_dato_crd_i  (agent_dato_crd_i[a]),
        .agent_link_req_i  (agent_link_req_i[a]),
        .agent_link_ack_o  (link_ack[a]),
        .init_done_i       (init_done),
        .take_down_i       (take_down[a]),
        .down_done_i       (down_done[a]),
        .up_o              (port_up[a]),
        .down_o            (port_down[a]),
        .acq_valid_o       (acq_valid[a]),
        .acq_o             (acq[a]),
        .acq_ready_i       (acq_ready[a]),
        .rel_valid_o       (rel_valid[a]),
        .rel_o             (rel[a]),
        .rel_ready_i       (rel_ready[a]),
        .rel_entry_i       (rel_entry),
        .wdata_valid_o     (wdata_valid[a]),
        .wdata_o           (wdata[a]),
        .lock_valid_o      (lock_valid[a]),
        .lock_o            (lock[a]),
        .lock_ready_i      (lock_ready[a]),
        .srsp_valid_o      (srsp_valid[a]),
        .srsp_o            (srsp[a]),
        .snp_valid_i       (snp_req_valid[a]),
        .snp_i             (trk_snp),
        .snp_ready_o       (snp_req_ready[a]),
        .snp_room_o        (snp_room[a]),
        .rsp_valid_i       (rsp_req_valid[a]),
        .rsp_i             (rsp_req[a]),
        .rsp_ready_o       (rsp_req_ready[a]),
        .grant_sent_o      (grant_sent[a]),
        .rsp_stall_o       (rsp_stall[a]),
        .rsp_wait_o        (rsp_wait[a]),
        .dato_valid_i      (dato_req_valid[a]),
        .dato_i            (mem_dato),
        .dato_ready_o      (dato_req_ready[a]),
        .dato_rsv_i        (dato_rsv[a]),
        .dato_room_o       (dato_room[a]),
        .fault_o           (port_fault[a]),
        .inj_i             (inj),
        .inj_fire_o        (port_inj_fire[a])
    );

    // Outbound sources of this agent
    assign snp_req_valid[a] = trk_snp_valid && (trk_snp_agent == AgentW'(a));
    assign dato_req_valid[a] = mem_dato_valid && (mem_dato_agent == AgentW'(a));
    assign rsp_req_valid[a][RspSrcTrk] = trk_rsp_valid[a];
    assign rsp_req[a][RspSrcTrk] = trk_rsp[a];
    assign trk_rsp_ready[a] = rsp_req_ready[a][RspSrcTrk];
    assign rsp_req_valid[a][RspSrcLock] = lock_rsp_valid[a];
    assign rsp_req[a][RspSrcLock] = lock_rsp[a];
    assign lock_rsp_ready[a] = rsp_req_ready[a][RspSrcLock];

    assign down_done[a] = trk_drained[a] && walk_done[a] && lock_done[a];
  end

  // Write-line beats of different agents never overlap, because the scheduler takes at most one
  // write-line in two cycles.
  always_comb begin
    wbuf_valid = 1'b0;
    wbuf = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      wbuf_valid = wbuf_valid | wdata_valid[a];
      wbuf = wbuf | (wdata[a] & {$bits(ckb_hn_wbeat_t){wdata_valid[a]}});
    end
  end

  // INGRESS SCHEDULER
  ckb_hn_arb #(
      .NumAgents(NumAgents)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .up_i            (port_up),
      .acq_valid_i     (acq_valid),
      .acq_i           (acq),
      .acq_ready_o     (acq_ready),
      .rel_valid_i     (rel_valid),
      .rel_i           (rel),
      .rel_ready_o     (rel_ready),
      .rel_entry_o     (rel_entry),
      .lock_valid_i    (lock_valid),
      .lock_i          (lock),
      .lock_ready_o    (lock_ready),
      .cfg_i           (cfg),
      .trk_cap_next_i  (trk_cap_next),
      .trk_free_i      (trk_free),
      .trk_count_i     (trk_count),
      .wr_free_i       (wr_free),
      .wr_free_entry_i (wr_free_entry),
      .wr_cap_next_i   (wr_cap_next),
      .wr_count_i      (wr_count),
      .adm_acq_valid_o (adm_acq_valid),
      .adm_acq_o       (adm_acq),
      .adm_rel_valid_o (adm_rel_valid),
      .adm_rel_o       (adm_rel),
      .adm_rel_entry_o (adm_rel_entry),
      .lock_msg_valid_o(lock_msg_valid),
      .lock_msg_o      (lock_msg),
      .lock_msg_ready_i(lock_msg_ready),
      .fault_o         (arb_fault),
      .rel_room_i      (rel_room)
  );

  // TRANSACTION TABLE
  ckb_hn_trk #(
      .NumAgents(NumAgents)
  ) u_trk (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .adm_acq_valid_i (adm_acq_valid),
      .adm_acq_i       (adm_acq),
      .adm_rel_valid_i (adm_rel_valid),
      .adm_rel_i       (adm_rel),
      .adm_rel_entry_i (adm_rel_entry),
      .trk_free_o      (trk_free),
      .trk_count_o     (trk_count),
      .wr_free_o       (wr_free),
      .wr_free_entry_o (wr_free_entry),
      .wr_count_o      (wr_count),
      .sf_req_valid_o  (sf_req_valid),
      .sf_req_o        (sf_req),
      .sf_req_ready_i  (sf_req_ready),
      .sf_rsp_valid_i  (sf_rsp_valid),
      .sf_rsp_i        (sf_rsp),
      .way_hold_o      (way_hold),
      .snp_valid_o     (trk_snp_valid),
      .snp_agent_o     (trk_snp_agent),
      .snp_o           (trk_snp),
      .snp_ready_i     (snp_req_ready),
      .snp_room_i      (snp_room),
      .srsp_valid_i    (srsp_valid),
      .srsp_i          (srsp),
      .rsp_valid_o     (trk_rsp_valid),
      .rsp_o           (trk_rsp),
      .rsp_ready_i     (trk_rsp_ready),
      .grant_sent_i    (grant_sent),
      .rsp_stall_i     (rsp_stall),
      .rsp_wait_i      (rsp_wait),
      .mrd_valid_o     (mrd_valid),
      .mrd_o           (mrd),
      .mrd_ready_i     (mrd_ready),
      .mrd_done_valid_i(mrd_done_valid),
      .mrd_done_trk_i  (mrd_done_trk),
      .dat_wait_i      (dato_wait),
      .mwr_valid_o     (mwr_valid),
      .mwr_o           (mwr),
      .mwr_ready_i     (mwr_ready),
      .mwr_done_valid_i(mwr_done_valid),
      .mwr_done_i      (mwr_done),
      .down_i          (port_down),
      .drained_o       (trk_drained),
      .tick_i          (tick),
      .snp_timeout_i   (cfg.snp_timeout),
      .fault_o         (trk_fault),
      .stale_event_o   (stale_event),
      .refuse_event_o  (refuse_event),
      .rel_room_o      (rel_room)
  );

  // SNOOP FILTER
  ckb_hn_sf #(
      .NumAgents(NumAgents)
  ) u_sf (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (sf_req_valid),
      .req_i        (sf_req),
      .req_ready_o  (sf_req_ready),
      .rsp_valid_o  (sf_rsp_valid),
      .rsp_o        (sf_rsp),
      .way_hold_i   (way_hold),
      .down_i       (port_down),
      .walk_done_o  (walk_done),
      .init_done_o  (init_done),
      .fault_o      (sf_fault),
      .inj_i        (inj),
      .inj_fire_o   (sf_inj_fire),
      .evict_event_o(evict_event)
  );

  // MEMORY PORT
  ckb_hn_mem #(
      .NumAgents(NumAgents)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .m_awvalid_o    (mem_awvalid),
      .m_awready_i    (m_awready_i),
      .m_awid_o       (m_awid_o),
      .m_awaddr_o     (m_awaddr_o),
      .m_awlen_o      (m_awlen_o),
      .m_awsize_o     (m_awsize_o),
      .m_awburst_o    (m_awburst_o),
      .m_awlock_o     (m_awlock_o),
      .m_awcache_o    (m_awcache_o),
      .m_awprot_o     (m_awprot_o),
      .m_awqos_o      (m_awqos_o),
      .m_awaddr_par_o (m_awaddr_par_o),
      .m_awctl_par_o  (m_awctl_par_o),
      .m_wvalid_o     (mem_wvalid),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata_o),
      .m_wstrb_o      (m_wstrb_o),
      .m_wlast_o      (m_wlast_o),
      .m_wdata_par_o  (m_wdata_par_o),
      .m_wstrb_par_o  (m_wstrb_par_o),
      .m_wlast_par_o  (m_wlast_par_o),
      .m_bvalid_i     (m_bvalid_i),
      .m_bready_o     (mem_bready),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i),
      .m_bpar_i       (m_bpar_i),
      .m_arvalid_o    (mem_arvalid),
      .m_arready_i    (m_arready_i),
      .m_arid_o       (m_arid_o),
      .m_araddr_o     (m_araddr_o),
      .m_arlen_o      (m_arlen_o),
      .m_arsize_o     (m_arsize_o),
      .m_arburst_o    (m_arburst_o),
      .m_arlock_o     (m_arlock_o),
      .m_arcache_o    (m_arcache_o),
      .m_arprot_o     (m_arprot_o),
      .m_arqos_o      (m_arqos_o),
      .m_araddr_par_o (m_araddr_par_o),
      .m_arctl_par_o  (m_arctl_par_o),
      .m_rvalid_i     (m_rvalid_i),
      .m_rready_o     (mem_rready),
      .m_rid_i        (m_rid_i),
      .m_rdata_i      (m_rdata_i),
      .m_rresp_i      (m_rresp_i),
      .m_rlast_i      (m_rlast_i),
      .m_rdata_par_i  (m_rdata_par_i),
      .m_rctl_par_i   (m_rctl_par_i),
      .rd_valid_i     (mrd_valid),
      .rd_i           (mrd),
      .rd_ready_o     (mrd_ready),
      .rd_done_valid_o(mrd_done_valid),
      .rd_done_trk_o  (mrd_done_trk),
      .wr_valid_i     (mwr_valid),
      .wr_i           (mwr),
      .wr_ready_o     (mwr_ready),
      .wr_done_valid_o(mwr_done_valid),
      .wr_done_o      (mwr_done),
      .wdata_valid_i  (wbuf_valid),
      .wdata_i        (wbuf),
      .dato_valid_o   (mem_dato_valid),
      .dato_agent_o   (mem_dato_agent),
      .dato_o         (mem_dato),
      .dato_ready_i   (dato_req_ready),
      .dato_room_i    (dato_room),
      .dato_rsv_o     (dato_rsv),
      .down_i         (port_down),
      .dato_wait_o    (dato_wait),
      .tick_i         (tick),
      .mem_timeout_i  (cfg.mem_timeout),
      .fault_o        (mem_fault),
      .inj_i          (inj),
      .inj_fire_o     (mem_inj_fire)
  );

  // LOCK UNIT
  ckb_hn_lock #(
      .NumAgents(NumAgents)
  ) u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .msg_valid_i  (lock_msg_valid),
      .msg_i        (lock_msg),
      .msg_ready_o  (lock_msg_ready),
      .cfg_i        (cfg),
      .rsp_valid_o  (lock_rsp_valid),
      .rsp_o        (lock_rsp),
      .rsp_ready_i  (lock_rsp_ready),
      .down_i       (port_down),
      .done_o       (lock_done),
      .fault_o      (lock_fault),
      .grant_event_o(lgrant_event),
      .err_event_o  (lock_err_event)
  );

  // SAFETY UNIT AND REGISTERS
  ckb_hn_safety #(
      .NumAgents(NumAgents)
  ) u_safety (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_fault_i   (port_fault),
      .arb_fault_i    (arb_fault),
      .trk_fault_i    (trk_fault),
      .sf_fault_i     (sf_fault),
      .mem_fault_i    (mem_fault),
      .lock_fault_i   (lock_fault),
      .down_i         (port_down),
      .offline_i      (offline),
      .take_down_o    (take_down),
      .cfg_i          (cfg),
      .tick_o         (tick),
      .inj_o          (inj),
      .port_inj_fire_i(port_inj_fire),
      .sf_inj_fire_i  (sf_inj_fire),
      .mem_inj_fire_i (mem_inj_fire),
      .fault_irq_o    (fault_irq_o),
      .fault_fatal_o  (fault_fatal_o),
      .fault_event_o  (fault_event_o),
      .fault_code_o   (fault_code_o),
      .log_ctl_i      (log_ctl),
      .log_stat_o     (log_stat)
  );

  ckb_hn_regs #(
      .NumAgents(NumAgents)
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
      .cfg_o           (cfg),
      .trk_cap_next_o  (trk_cap_next),
      .wr_cap_next_o   (wr_cap_next),
      .offline_o       (offline),
      .up_i            (port_up),
      .down_i          (port_down),
      .init_done_i     (init_done),
      .stale_event_i   (stale_event),
      .evict_event_i   (evict_event),
      .refuse_event_i  (refuse_event),
      .lgrant_event_i  (lgrant_event),
      .lock_err_event_i(lock_err_event),
      .log_ctl_o       (log_ctl),
      .log_stat_i      (log_stat)
  );

  // OUTPUTS
  // Valid, credit and acknowledge outputs are gated by the reset pin itself, so they are low while
  // it is low whatever the flops hold.
  assign agent_req_crd_o = req_crd & {NumAgents{{2{rst_ni}}}};
  assign agent_dati_crd_o = dati_crd & {NumAgents{rst_ni}};
  assign agent_srsp_crd_o = srsp_crd & {NumAgents{rst_ni}};
  assign agent_snp_valid_o = snp_valid & {NumAgents{rst_ni}};
  assign agent_rsp_valid_o = rsp_valid & {NumAgents{rst_ni}};
  assign agent_dato_valid_o = dato_valid & {NumAgents{rst_ni}};
  assign agent_link_ack_o = link_ack & {NumAgents{rst_ni}};
  assign pready_o = apb_ready && rst_ni;
  assign m_awvalid_o = mem_awvalid && rst_ni;
  assign m_wvalid_o = mem_wvalid && rst_ni;
  assign m_bready_o = mem_bready && rst_ni;
  assign m_arvalid_o = mem_arvalid && rst_ni;
  assign m_rready_o = mem_rready && rst_ni;

  // ASSERTIONS
  `include "ckb_assert.svh"
  `CKB_ASSERT(a_agents_range, (NumAgents >= 1) && (NumAgents <= MaxAgents))
  `CKB_ASSERT(a_wdata_one_source, $onehot0(wdata_valid))

endmodule
