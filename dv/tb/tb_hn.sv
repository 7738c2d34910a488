// Testbench harness of the home node with four agent links, driven from cocotb.
module tb_hn
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    localparam int unsigned Agents = 4
) (
    input logic clk,
    input logic rst_n,

    // AGENT REQ
    input  logic [Agents-1:0]                agent_req_valid_i,
    input  logic [Agents-1:0][    FlitW-1:0] agent_req_flit_i,
    input  logic [Agents-1:0][FlitBytes-1:0] agent_req_par_i,
    output logic [Agents-1:0][          1:0] agent_req_crd_o,

    // AGENT DAT IN
    input  logic [Agents-1:0]                  agent_dati_valid_i,
    input  logic [Agents-1:0][    DatHdrW-1:0] agent_dati_hdr_i,
    input  logic [Agents-1:0][DatHdrBytes-1:0] agent_dati_hpar_i,
    input  logic [Agents-1:0][      HalfW-1:0] agent_dati_data_i,
    input  logic [Agents-1:0][  FlitBytes-1:0] agent_dati_dpar_i,
    output logic [Agents-1:0]                  agent_dati_crd_o,

    // AGENT SRSP
    input  logic [Agents-1:0]                agent_srsp_valid_i,
    input  logic [Agents-1:0][    FlitW-1:0] agent_srsp_flit_i,
    input  logic [Agents-1:0][FlitBytes-1:0] agent_srsp_par_i,
    output logic [Agents-1:0]                agent_srsp_crd_o,

    // AGENT SNP
    output logic [Agents-1:0]                agent_snp_valid_o,
    output logic [Agents-1:0][    FlitW-1:0] agent_snp_flit_o,
    output logic [Agents-1:0][FlitBytes-1:0] agent_snp_par_o,
    input  logic [Agents-1:0]                agent_snp_crd_i,

    // AGENT RSP
    output logic [Agents-1:0]                agent_rsp_valid_o,
    output logic [Agents-1:0][    FlitW-1:0] agent_rsp_flit_o,
    output logic [Agents-1:0][FlitBytes-1:0] agent_rsp_par_o,
    input  logic [Agents-1:0]                agent_rsp_crd_i,

    // AGENT DAT OUT
    output logic [Agents-1:0]                  agent_dato_valid_o,
    output logic [Agents-1:0][    DatHdrW-1:0] agent_dato_hdr_o,
    output logic [Agents-1:0][DatHdrBytes-1:0] agent_dato_hpar_o,
    output logic [Agents-1:0][      HalfW-1:0] agent_dato_data_o,
    output logic [Agents-1:0][  FlitBytes-1:0] agent_dato_dpar_o,
    input  logic [Agents-1:0]                  agent_dato_crd_i,

    // AGENT LINK
    input  logic [Agents-1:0] agent_link_req_i,
    output logic [Agents-1:0] agent_link_ack_o,

    // MEMORY AW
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

    // MEMORY W
    output logic                 m_wvalid_o,
    input  logic                 m_wready_i,
    output logic [    HalfW-1:0] m_wdata_o,
    output logic [HalfBytes-1:0] m_wstrb_o,
    output logic                 m_wlast_o,
    output logic [HalfBytes-1:0] m_wdata_par_o,
    output logic [          3:0] m_wstrb_par_o,
    output logic                 m_wlast_par_o,

    // MEMORY B
    input  logic              m_bvalid_i,
    output logic              m_bready_o,
    input  logic [MemIdW-1:0] m_bid_i,
    input  logic [       1:0] m_bresp_i,
    input  logic [       1:0] m_bpar_i,

    // MEMORY AR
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

    // MEMORY R
    input  logic                 m_rvalid_i,
    output logic                 m_rready_o,
    input  logic [   MemIdW-1:0] m_rid_i,
    input  logic [    HalfW-1:0] m_rdata_i,
    input  logic [          1:0] m_rresp_i,
    input  logic                 m_rlast_i,
    input  logic [HalfBytes-1:0] m_rdata_par_i,
    input  logic [          1:0] m_rctl_par_i,

    // APB4
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // FAULTS
    output logic                    fault_irq_o,
    output logic                    fault_fatal_o,
    output logic                    fault_event_o,
    output logic [HnFaultCodeW-1:0] fault_code_o,

    // HARNESS CHECKS
    output logic [31:0] cycle_o
);

  // CYCLE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_o <= '0;
    end else begin
      cycle_o <= cycle_o + 1'b1;
    end
  end

  // HOME NODE
  ckb_hn #(
      .NumAgents(Agents)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .agent_req_valid_i (agent_req_valid_i),
      .agent_req_flit_i  (agent_req_flit_i),
      .agent_req_par_i   (agent_req_par_i),
      .agent_req_crd_o   (agent_req_crd_o),
      .agent_dati_valid_i(agent_dati_valid_i),
      .agent_dati_hdr_i  (agent_dati_hdr_i),
      .agent_dati_hpar_i (agent_dati_hpar_i),
      .agent_dati_data_i (agent_dati_data_i),
      .agent_dati_dpar_i (agent_dati_dpar_i),
      .agent_dati_crd_o  (agent_dati_crd_o),
      .agent_srsp_valid_i(agent_srsp_valid_i),
      .agent_srsp_flit_i (agent_srsp_flit_i),
      .agent_srsp_par_i  (agent_srsp_par_i),
      .agent_srsp_crd_o  (agent_srsp_crd_o),
      .agent_snp_valid_o (agent_snp_valid_o),
      .agent_snp_flit_o  (agent_snp_flit_o),
      .agent_snp_par_o   (agent_snp_par_o),
      .agent_snp_crd_i   (agent_snp_crd_i),
      .agent_rsp_valid_o (agent_rsp_valid_o),
      .agent_rsp_flit_o  (agent_rsp_flit_o),
      .agent_rsp_par_o   (agent_rsp_par_o),
      .agent_rsp_crd_i   (agent_rsp_crd_i),
      .agent_dato_valid_o(agent_dato_valid_o),
      .agent_dato_hdr_o  (agent_dato_hdr_o),
      .agent_dato_hpar_o (agent_dato_hpar_o),
      .agent_dato_data_o (agent_dato_data_o),
      .agent_dato_dpar_o (agent_dato_dpar_o),
      .agent_dato_crd_i  (agent_dato_crd_i),
      .agent_link_req_i  (agent_link_req_i),
      .agent_link_ack_o  (agent_link_ack_o),
      .m_awvalid_o       (m_awvalid_o),
      .m_awready_i       (m_awready_i),
      .m_awid_o          (m_awid_o),
      .m_awaddr_o        (m_awaddr_o),
      .m_awlen_o         (m_awlen_o),
      .m_awsize_o        (m_awsize_o),
      .m_awburst_o       (m_awburst_o),
      .m_awlock_o        (m_awlock_o),
      .m_awcache_o       (m_awcache_o),
      .m_awprot_o        (m_awprot_o),
      .m_awqos_o         (m_awqos_o),
      .m_awaddr_par_o    (m_awaddr_par_o),
      .m_awctl_par_o     (m_awctl_par_o),
      .m_wvalid_o        (m_wvalid_o),
      .m_wready_i        (m_wready_i),
      .m_wdata_o         (m_wdata_o),
      .m_wstrb_o         (m_wstrb_o),
      .m_wlast_o         (m_wlast_o),
      .m_wdata_par_o     (m_wdata_par_o),
      .m_wstrb_par_o     (m_wstrb_par_o),
      .m_wlast_par_o     (m_wlast_par_o),
      .m_bvalid_i        (m_bvalid_i),
      .m_bready_o        (m_bready_o),
      .m_bid_i           (m_bid_i),
      .m_bresp_i         (m_bresp_i),
      .m_bpar_i          (m_bpar_i),
      .m_arvalid_o       (m_arvalid_o),
      .m_arready_i       (m_arready_i),
      .m_arid_o          (m_arid_o),
      .m_araddr_o        (m_araddr_o),
      .m_arlen_o         (m_arlen_o),
      .m_arsize_o        (m_arsize_o),
      .m_arburst_o       (m_arburst_o),
      .m_arlock_o        (m_arlock_o),
      .m_arcache_o       (m_arcache_o),
      .m_arprot_o        (m_arprot_o),
      .m_arqos_o         (m_arqos_o),
      .m_araddr_par_o    (m_araddr_par_o),
      .m_arctl_par_o     (m_arctl_par_o),
      .m_rvalid_i        (m_rvalid_i),
      .m_rready_o        (m_rready_o),
      .m_rid_i           (m_rid_i),
      .m_rdata_i         (m_rdata_i),
      .m_rresp_i         (m_rresp_i),
      .m_rlast_i         (m_rlast_i),
      .m_rdata_par_i     (m_rdata_par_i),
      .m_rctl_par_i      (m_rctl_par_i),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .fault_irq_o       (fault_irq_o),
      .fault_fatal_o     (fault_fatal_o),
      .fault_event_o     (fault_event_o),
      .fault_code_o      (fault_code_o)
  );

endmodule
