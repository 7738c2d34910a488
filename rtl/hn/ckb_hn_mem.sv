// Home node memory port: AXI4 master for whole-line reads and writes, with their data buffers.
module ckb_hn_mem
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AW
    output logic                   m_awvalid_o,
    input  logic                   m_awready_i,
    output logic [     MemIdW-1:0] m_awid_o,
    output logic [      AddrW-1:0] m_awaddr_o,
    output logic [    AxiLenW-1:0] m_awlen_o,
    output logic [            2:0] m_awsize_o,
    output logic [            1:0] m_awburst_o,
    output logic                   m_awlock_o,
    output logic [            3:0] m_awcache_o,
    output logic [            2:0] m_awprot_o,
    output logic [            3:0] m_awqos_o,
    output logic [  AddrBytes-1:0] m_awaddr_par_o,
    output logic [AxiCtlBytes-1:0] m_awctl_par_o,

    // W
    output logic                 m_wvalid_o,
    input  logic                 m_wready_i,
    output logic [    HalfW-1:0] m_wdata_o,
    output logic [HalfBytes-1:0] m_wstrb_o,
    output logic                 m_wlast_o,
    output logic [HalfBytes-1:0] m_wdata_par_o,
    output logic [          3:0] m_wstrb_par_o,
    output logic                 m_wlast_par_o,

    // B
    input  logic              m_bvalid_i,
    output logic              m_bready_o,
    input  logic [MemIdW-1:0] m_bid_i,
    input  logic [       1:0] m_bresp_i,
    input  logic [       1:0] m_bpar_i,

    // AR
    output logic                   m_arvalid_o,
    input  logic                   m_arready_i,
    output logic [     MemIdW-1:0] m_arid_o,
    output logic [      AddrW-1:0] m_araddr_o,
    output logic [    AxiLenW-1:0] m_arlen_o,
    output logic [            2:0] m_arsize_o,
    output logic [            1:0] m_arburst_o,
    output logic                   m_arlock_o,
    output logic [            3:0] m_arcache_o,
    output logic [            2:0] m_arprot_o,
    output logic [            3:0] m_arqos_o,
    output logic [  AddrBytes-1:0] m_araddr_par_o,
    output logic [AxiCtlBytes-1:0] m_arctl_par_o,

    // R
    input  logic                 m_rvalid_i,
    output logic                 m_rready_o,
    input  logic [   MemIdW-1:0] m_rid_i,
    input  logic [    HalfW-1:0] m_rdata_i,
    input  logic [          1:0] m_rresp_i,
    input  logic                 m_rlast_i,
    input  logic [HalfBytes-1:0] m_rdata_par_i,
    input  logic [          1:0] m_rctl_par_i,

    // TRANSACTION TABLE
    input  logic                            rd_valid_i,
    input  ckb_hn_mem_rd_t                  rd_i,
    output logic                            rd_ready_o,
    output logic                            rd_done_valid_o,
    output logic              [ReqTrkW-1:0] rd_done_trk_o,
    input  logic                            wr_valid_i,
    input  ckb_hn_mem_wr_t                  wr_i,
    output logic                            wr_ready_o,
    output logic                            wr_done_valid_o,
    output ckb_hn_mem_wdone_t               wr_done_o,        // in application order, never stalled
    input  logic                            wdata_valid_i,
    input  ckb_hn_wbeat_t                   wdata_i,          // never stalled

    // DAT OUT
    output logic                         dato_valid_o,
    output logic         [   AgentW-1:0] dato_agent_o,
    output ckb_hn_beat_t                 dato_o,
    input  logic         [NumAgents-1:0] dato_ready_i,
    input  logic         [NumAgents-1:0] dato_room_i,
    output logic         [NumAgents-1:0] dato_rsv_o,
    input  logic         [NumAgents-1:0] down_i,
    output logic         [NumReqTrk-1:0] dato_wait_o,

    // SAFETY
    input  logic                tick_i,
    input  logic          [7:0] mem_timeout_i,
    output ckb_hn_fault_t       fault_o,
    input  ckb_hn_inj_t         inj_i,
    output logic                inj_fire_o
);

  localparam int unsigned RdFaults = 5;
  localparam int unsigned WrFaults = 3;
  localparam int unsigned NumSrc = RdFaults + WrFaults;
  localparam int unsigned SrcW = $clog2(NumSrc);

  // READ PATH
  logic                          ar_valid;
  logic                          ar_ready;
  logic          [   MemIdW-1:0] ar_id;
  logic          [LineAddrW-1:0] ar_laddr;
  logic          [AddrBytes-1:0] ar_apar;
  ckb_hn_fault_t [ RdFaults-1:0] rd_fault;
  logic                          rd_inj_fire;

  ckb_hn_mem_rd #(
      .NumAgents(NumAgents)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_valid_i     (rd_valid_i),
      .rd_i           (rd_i),
      .rd_ready_o     (rd_ready_o),
      .rd_done_valid_o(rd_done_valid_o),
      .rd_done_trk_o  (rd_done_trk_o),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_id_o        (ar_id),
      .ar_laddr_o     (ar_laddr),
      .ar_apar_o      (ar_apar),
      .m_rvalid_i     (m_rvalid_i),
      .m_rready_o     (m_rready_o),
      .m_rid_i        (m_rid_i),
      .m_rdata_i      (m_rdata_i),
      .m_rresp_i      (m_rresp_i),
      .m_rlast_i      (m_rlast_i),
      .m_rdata_par_i  (m_rdata_par_i),
      .m_rctl_par_i   (m_rctl_par_i),
      .dato_valid_o   (dato_valid_o),
      .dato_agent_o   (dato_agent_o),
      .dato_o         (dato_o),
      .dato_ready_i   (dato_ready_i),
      .dato_room_i    (dato_room_i),
      .dato_rsv_o     (dato_rsv_o),
      .down_i         (down_i),
      .dato_wait_o    (dato_wait_o),
      .tick_i         (tick_i),
      .mem_timeout_i  (mem_timeout_i),
      .fault_o        (rd_fault),
      .inj_i          (inj_i),
      .inj_fire_o     (rd_inj_fire)
  );

  // WRITE PATH
  logic                          aw_valid;
  logic                          aw_ready;
  logic          [LineAddrW-1:0] aw_laddr;
  logic          [AddrBytes-1:0] aw_apar;
  ckb_hn_fault_t [ WrFaults-1:0] wr_fault;
  logic                          wr_inj_fire;

  ckb_hn_mem_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (wr_valid_i),
      .wr_i           (wr_i),
      .wr_ready_o     (wr_ready_o),
      .wr_done_valid_o(wr_done_valid_o),
      .wr_done_o      (wr_done_o),
      .wdata_valid_i  (wdata_valid_i),
      .wdata_i        (wdata_i),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (aw_ready),
      .aw_laddr_o     (aw_laddr),
      .aw_apar_o      (aw_apar),
      .m_wvalid_o     (m_wvalid_o),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata_o),
      .m_wstrb_o      (m_wstrb_o),
      .m_wlast_o      (m_wlast_o),
      .m_wdata_par_o  (m_wdata_par_o),
      .m_wstrb_par_o  (m_wstrb_par_o),
      .m_wlast_par_o  (m_wlast_par_o),
      .m_bvalid_i     (m_bvalid_i),
      .m_bready_o     (m_bready_o),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i),
      .m_bpar_i       (m_bpar_i),
      .tick_i         (tick_i),
      .mem_timeout_i  (mem_timeout_i),
      .fault_o        (wr_fault),
      .inj_i          (inj_i),
      .inj_fire_o     (wr_inj_fire)
  );

  // ADDRESS PINS
  // One address injection point covers both channels, and AW takes a flip offered to both.
  logic aw_inj_want;
  logic aw_inj_fire;
  logic ar_inj_fire;

  ckb_hn_mem_ax u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_valid),
      .in_ready_o (aw_ready),
      .in_id_i    ('0),
      .in_laddr_i (aw_laddr),
      .in_apar_i  (aw_apar),
      .valid_o    (m_awvalid_o),
      .ready_i    (m_awready_i),
      .id_o       (m_awid_o),
      .addr_o     (m_awaddr_o),
      .len_o      (m_awlen_o),
      .size_o     (m_awsize_o),
      .burst_o    (m_awburst_o),
      .lock_o     (m_awlock_o),
      .cache_o    (m_awcache_o),
      .prot_o     (m_awprot_o),
      .qos_o      (m_awqos_o),
      .addr_par_o (m_awaddr_par_o),
      .ctl_par_o  (m_awctl_par_o),
      .inj_i      (inj_i),
      .inj_yield_i(1'b0),
      .inj_want_o (aw_inj_want),
      .inj_fire_o (aw_inj_fire)
  );

  // verilator lint_off PINCONNECTEMPTY
  ckb_hn_mem_ax u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid),
      .in_ready_o (ar_ready),
      .in_id_i    (ar_id),
      .in_laddr_i (ar_laddr),
      .in_apar_i  (ar_apar),
      .valid_o    (m_arvalid_o),
      .ready_i    (m_arready_i),
      .id_o       (m_arid_o),
      .addr_o     (m_araddr_o),
      .len_o      (m_arlen_o),
      .size_o     (m_arsize_o),
      .burst_o    (m_arburst_o),
      .lock_o     (m_arlock_o),
      .cache_o    (m_arcache_o),
      .prot_o     (m_arprot_o),
      .qos_o      (m_arqos_o),
      .addr_par_o (m_araddr_par_o),
      .ctl_par_o  (m_arctl_par_o),
      .inj_i      (inj_i),
      .inj_yield_i(aw_inj_want),
      .inj_want_o (),
      .inj_fire_o (ar_inj_fire)
  );
  // verilator lint_on PINCONNECTEMPTY

  logic inj_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fire_q <= 1'b0;
    end else begin
      inj_fire_q <= rd_inj_fire || wr_inj_fire || aw_inj_fire || ar_inj_fire;
    end
  end

  assign inj_fire_o = inj_fire_q;

  // FAULT REPORT
  // Each source keeps one pending fault and takes its turn on the single output. A source that
  // fires again while its fault waits drops the new one. The drop rides on the report of the same
  // cycle, which always exists because the waiting fault makes the arbiter grant.
  ckb_hn_fault_t [         NumSrc-1:0] src;
  ckb_hn_fault_t [         NumSrc-1:0] pend_q;
  logic          [         NumSrc-1:0] pend_valid;
  logic          [         NumSrc-1:0] pend_gnt;
  logic          [           SrcW-1:0] pend_idx;
  logic                                pend_any;
  logic          [         NumSrc-1:0] drop;
  logic          [HnNumFaultCodes-1:0] drop_codes;
  ckb_hn_fault_t fault_q, fault_d;

  assign src = {wr_fault, rd_fault};

  for (genvar s = 0; s < NumSrc; s++) begin : g_pend_valid
    assign pend_valid[s] = pend_q[s].valid;
    assign drop[s] = src[s].valid && pend_q[s].valid && !pend_gnt[s];
  end

  ckb_rr_arb #(
      .N(NumSrc)
  ) u_fault_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pend_valid),
      .advance_i  (1'b1),
      .gnt_o      (pend_gnt),
      .gnt_idx_o  (pend_idx),
      .gnt_valid_o(pend_any)
  );

  always_comb begin
    drop_codes = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (drop[s]) begin
        drop_codes[src[s].code] = 1'b1;
      end
    end
    fault_d = '0;
    if (pend_any) begin
      fault_d.valid = 1'b1;
      fault_d.code  = pend_q[pend_idx].code;
      fault_d.index = pend_q[pend_idx].index;
      fault_d.lost  = (drop != '0);
      fault_d.seen  = drop_codes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      fault_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (!pend_q[s].valid || pend_gnt[s]) begin
          pend_q[s] <= src[s];
        end
      end
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_one_flip, $onehot0({rd_inj_fire, wr_inj_fire, aw_inj_fire, ar_inj_fire}))
  `CKB_ASSERT(a_agents_range, (NumAgents >= 1) && (NumAgents <= MaxAgents))
  `CKB_ASSERT(a_drop_reported, (drop != '0) |-> pend_any)
  for (genvar s = 0; s < NumSrc; s++) begin : g_src_checks
    `CKB_ASSERT(a_src_plain, !src[s].lost && (src[s].seen == '0))
  end
  `CKB_COVER(c_fault_queued, $countones(pend_valid) > 1)
  `CKB_COVER(c_fault_dropped, drop != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
