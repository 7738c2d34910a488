// System harness of the one-port bridge on agent 0 of a four-agent home node, with cocotb signal names.
module tb_hn_sys
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    localparam int unsigned Agents = 4,
    localparam int unsigned DataW = 256,
    localparam int unsigned IdW = 6,
    localparam int unsigned StrbW = DataW / 8,
    localparam int unsigned CountW = 32
) (
    input logic clk,
    input logic rst_n,    // bridge
    input logic hn_rst_n, // home node

    // BRIDGE AXI4 AW
    input  logic               s_axi_awvalid,
    output logic               s_axi_awready,
    input  logic [    IdW-1:0] s_axi_awid,
    input  logic [  AddrW-1:0] s_axi_awaddr,
    input  logic [AxiLenW-1:0] s_axi_awlen,
    input  logic [        2:0] s_axi_awsize,
    input  logic [        1:0] s_axi_awburst,
    input  logic               s_axi_awlock,
    input  logic [        3:0] s_axi_awcache,
    input  logic [        2:0] s_axi_awprot,
    input  logic [        3:0] s_axi_awqos,

    // BRIDGE AXI4 W
    input  logic             s_axi_wvalid,
    output logic             s_axi_wready,
    input  logic [DataW-1:0] s_axi_wdata,
    input  logic [StrbW-1:0] s_axi_wstrb,
    input  logic             s_axi_wlast,

    // BRIDGE AXI4 B
    output logic           s_axi_bvalid,
    input  logic           s_axi_bready,
    output logic [IdW-1:0] s_axi_bid,
    output logic [    1:0] s_axi_bresp,
    output logic [    1:0] s_axi_bpar,

    // BRIDGE AXI4 AR
    input  logic               s_axi_arvalid,
    output logic               s_axi_arready,
    input  logic [    IdW-1:0] s_axi_arid,
    input  logic [  AddrW-1:0] s_axi_araddr,
    input  logic [AxiLenW-1:0] s_axi_arlen,
    input  logic [        2:0] s_axi_arsize,
    input  logic [        1:0] s_axi_arburst,
    input  logic               s_axi_arlock,
    input  logic [        3:0] s_axi_arcache,
    input  logic [        2:0] s_axi_arprot,
    input  logic [        3:0] s_axi_arqos,

    // BRIDGE AXI4 R
    output logic             s_axi_rvalid,
    input  logic             s_axi_rready,
    output logic [  IdW-1:0] s_axi_rid,
    output logic [DataW-1:0] s_axi_rdata,
    output logic [      1:0] s_axi_rresp,
    output logic             s_axi_rlast,
    output logic [StrbW-1:0] s_axi_rdata_par,
    output logic [      1:0] s_axi_rctl_par,

    // BRIDGE APB4
    input  logic [11:0] s_apb_paddr,
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,

    // BRIDGE PARITY INJECTION
    input logic [  AddrBytes-1:0] inj_awaddr_par,
    input logic [AxiCtlBytes-1:0] inj_awctl_par,
    input logic [     CountW-1:0] inj_aw_index,
    input logic [      StrbW-1:0] inj_wdata_par,
    input logic [    StrbW/8-1:0] inj_wstrb_par,
    input logic                   inj_wlast_par,
    input logic [     CountW-1:0] inj_w_index,
    input logic [  AddrBytes-1:0] inj_araddr_par,
    input logic [AxiCtlBytes-1:0] inj_arctl_par,
    input logic [     CountW-1:0] inj_ar_index,

    // BRIDGE HANDSHAKE COUNTS AND CHECKS
    output logic [CountW-1:0] aw_count,
    output logic [CountW-1:0] w_count,
    output logic [CountW-1:0] ar_count,
    output logic [       1:0] b_par_bad,
    output logic [ StrbW-1:0] r_dpar_bad,
    output logic [       1:0] r_cpar_bad,
    output logic [       3:0] proto_bad,
    input  logic              clear_flags,

    // BRIDGE FAULTS
    output logic                  fault_irq_o,
    output logic                  fault_fatal_o,
    output logic                  fault_event_o,
    output logic [FaultCodeW-1:0] fault_code_o,

    // LINK OF AGENT 0, SEEN FROM THE BRIDGE
    // Copies of the wires between the bridge and the home, named after the bridge's ports.
    output logic                   fab_req_valid_o,
    output logic [      FlitW-1:0] fab_req_flit_o,
    output logic [  FlitBytes-1:0] fab_req_par_o,
    output logic [            1:0] fab_req_crd_i,
    output logic                   fab_dato_valid_o,
    output logic [    DatHdrW-1:0] fab_dato_hdr_o,
    output logic [DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic [      HalfW-1:0] fab_dato_data_o,
    output logic [  HalfBytes-1:0] fab_dato_dpar_o,
    output logic                   fab_dato_crd_i,
    output logic                   fab_srsp_valid_o,
    output logic [      FlitW-1:0] fab_srsp_flit_o,
    output logic [  FlitBytes-1:0] fab_srsp_par_o,
    output logic                   fab_srsp_crd_i,
    output logic                   fab_snp_valid_i,
    output logic [      FlitW-1:0] fab_snp_flit_i,
    output logic [  FlitBytes-1:0] fab_snp_par_i,
    output logic                   fab_snp_crd_o,
    output logic                   fab_rsp_valid_i,
    output logic [      FlitW-1:0] fab_rsp_flit_i,
    output logic [  FlitBytes-1:0] fab_rsp_par_i,
    output logic                   fab_rsp_crd_o,
    output logic                   fab_dati_valid_i,
    output logic [    DatHdrW-1:0] fab_dati_hdr_i,
    output logic [DatHdrBytes-1:0] fab_dati_hpar_i,
    output logic [      HalfW-1:0] fab_dati_data_i,
    output logic [  HalfBytes-1:0] fab_dati_dpar_i,
    output logic                   fab_dati_crd_o,
    output logic                   fab_link_req_o,
    output logic                   fab_link_ack_i,

    // AGENTS 1 TO 3 REQ
    input  logic [Agents-1:1]                agent_req_valid_i,
    input  logic [Agents-1:1][    FlitW-1:0] agent_req_flit_i,
    input  logic [Agents-1:1][FlitBytes-1:0] agent_req_par_i,
    output logic [Agents-1:1][          1:0] agent_req_crd_o,

    // AGENTS 1 TO 3 DAT IN
    input  logic [Agents-1:1]                  agent_dati_valid_i,
    input  logic [Agents-1:1][    DatHdrW-1:0] agent_dati_hdr_i,
    input  logic [Agents-1:1][DatHdrBytes-1:0] agent_dati_hpar_i,
    input  logic [Agents-1:1][      HalfW-1:0] agent_dati_data_i,
    input  logic [Agents-1:1][  HalfBytes-1:0] agent_dati_dpar_i,
    output logic [Agents-1:1]                  agent_dati_crd_o,

    // AGENTS 1 TO 3 SRSP
    input  logic [Agents-1:1]                agent_srsp_valid_i,
    input  logic [Agents-1:1][    FlitW-1:0] agent_srsp_flit_i,
    input  logic [Agents-1:1][FlitBytes-1:0] agent_srsp_par_i,
    output logic [Agents-1:1]                agent_srsp_crd_o,

    // AGENTS 1 TO 3 SNP
    output logic [Agents-1:1]                agent_snp_valid_o,
    output logic [Agents-1:1][    FlitW-1:0] agent_snp_flit_o,
    output logic [Agents-1:1][FlitBytes-1:0] agent_snp_par_o,
    input  logic [Agents-1:1]                agent_snp_crd_i,

    // AGENTS 1 TO 3 RSP
    output logic [Agents-1:1]                agent_rsp_valid_o,
    output logic [Agents-1:1][    FlitW-1:0] agent_rsp_flit_o,
    output logic [Agents-1:1][FlitBytes-1:0] agent_rsp_par_o,
    input  logic [Agents-1:1]                agent_rsp_crd_i,

    // AGENTS 1 TO 3 DAT OUT
    output logic [Agents-1:1]                  agent_dato_valid_o,
    output logic [Agents-1:1][    DatHdrW-1:0] agent_dato_hdr_o,
    output logic [Agents-1:1][DatHdrBytes-1:0] agent_dato_hpar_o,
    output logic [Agents-1:1][      HalfW-1:0] agent_dato_data_o,
    output logic [Agents-1:1][  HalfBytes-1:0] agent_dato_dpar_o,
    input  logic [Agents-1:1]                  agent_dato_crd_i,

    // AGENTS 1 TO 3 LINK
    input  logic [Agents-1:1] agent_link_req_i,
    output logic [Agents-1:1] agent_link_ack_o,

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

    // HOME APB4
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

    // HOME FAULTS
    output logic                    hn_fault_irq_o,
    output logic                    hn_fault_fatal_o,
    output logic                    hn_fault_event_o,
    output logic [HnFaultCodeW-1:0] hn_fault_code_o
);

  // HOME SIDE OF EVERY LINK
  logic [Agents-1:0]                  home_req_valid;
  logic [Agents-1:0][      FlitW-1:0] home_req_flit;
  logic [Agents-1:0][  FlitBytes-1:0] home_req_par;
  logic [Agents-1:0][            1:0] home_req_crd;
  logic [Agents-1:0]                  home_dati_valid;
  logic [Agents-1:0][    DatHdrW-1:0] home_dati_hdr;
  logic [Agents-1:0][DatHdrBytes-1:0] home_dati_hpar;
  logic [Agents-1:0][      HalfW-1:0] home_dati_data;
  logic [Agents-1:0][  HalfBytes-1:0] home_dati_dpar;
  logic [Agents-1:0]                  home_dati_crd;
  logic [Agents-1:0]                  home_srsp_valid;
  logic [Agents-1:0][      FlitW-1:0] home_srsp_flit;
  logic [Agents-1:0][  FlitBytes-1:0] home_srsp_par;
  logic [Agents-1:0]                  home_srsp_crd;
  logic [Agents-1:0]                  home_snp_valid;
  logic [Agents-1:0][      FlitW-1:0] home_snp_flit;
  logic [Agents-1:0][  FlitBytes-1:0] home_snp_par;
  logic [Agents-1:0]                  home_snp_crd;
  logic [Agents-1:0]                  home_rsp_valid;
  logic [Agents-1:0][      FlitW-1:0] home_rsp_flit;
  logic [Agents-1:0][  FlitBytes-1:0] home_rsp_par;
  logic [Agents-1:0]                  home_rsp_crd;
  logic [Agents-1:0]                  home_dato_valid;
  logic [Agents-1:0][    DatHdrW-1:0] home_dato_hdr;
  logic [Agents-1:0][DatHdrBytes-1:0] home_dato_hpar;
  logic [Agents-1:0][      HalfW-1:0] home_dato_data;
  logic [Agents-1:0][  HalfBytes-1:0] home_dato_dpar;
  logic [Agents-1:0]                  home_dato_crd;
  logic [Agents-1:0]                  home_link_req;
  logic [Agents-1:0]                  home_link_ack;

  // AGENT 0 IS THE BRIDGE
  assign home_req_valid     = {agent_req_valid_i, fab_req_valid_o};
  assign home_req_flit      = {agent_req_flit_i, fab_req_flit_o};
  assign home_req_par       = {agent_req_par_i, fab_req_par_o};
  assign home_dati_valid    = {agent_dati_valid_i, fab_dato_valid_o};
  assign home_dati_hdr      = {agent_dati_hdr_i, fab_dato_hdr_o};
  assign home_dati_hpar     = {agent_dati_hpar_i, fab_dato_hpar_o};
  assign home_dati_data     = {agent_dati_data_i, fab_dato_data_o};
  assign home_dati_dpar     = {agent_dati_dpar_i, fab_dato_dpar_o};
  assign home_srsp_valid    = {agent_srsp_valid_i, fab_srsp_valid_o};
  assign home_srsp_flit     = {agent_srsp_flit_i, fab_srsp_flit_o};
  assign home_srsp_par      = {agent_srsp_par_i, fab_srsp_par_o};
  assign home_snp_crd       = {agent_snp_crd_i, fab_snp_crd_o};
  assign home_rsp_crd       = {agent_rsp_crd_i, fab_rsp_crd_o};
  assign home_dato_crd      = {agent_dato_crd_i, fab_dati_crd_o};
  assign home_link_req      = {agent_link_req_i, fab_link_req_o};

  assign fab_req_crd_i      = home_req_crd[0];
  assign fab_dato_crd_i     = home_dati_crd[0];
  assign fab_srsp_crd_i     = home_srsp_crd[0];
  assign fab_snp_valid_i    = home_snp_valid[0];
  assign fab_snp_flit_i     = home_snp_flit[0];
  assign fab_snp_par_i      = home_snp_par[0];
  assign fab_rsp_valid_i    = home_rsp_valid[0];
  assign fab_rsp_flit_i     = home_rsp_flit[0];
  assign fab_rsp_par_i      = home_rsp_par[0];
  assign fab_dati_valid_i   = home_dato_valid[0];
  assign fab_dati_hdr_i     = home_dato_hdr[0];
  assign fab_dati_hpar_i    = home_dato_hpar[0];
  assign fab_dati_data_i    = home_dato_data[0];
  assign fab_dati_dpar_i    = home_dato_dpar[0];
  assign fab_link_ack_i     = home_link_ack[0];

  // AGENTS 1 TO 3 ARE PINS
  assign agent_req_crd_o    = home_req_crd[Agents-1:1];
  assign agent_dati_crd_o   = home_dati_crd[Agents-1:1];
  assign agent_srsp_crd_o   = home_srsp_crd[Agents-1:1];
  assign agent_snp_valid_o  = home_snp_valid[Agents-1:1];
  assign agent_snp_flit_o   = home_snp_flit[Agents-1:1];
  assign agent_snp_par_o    = home_snp_par[Agents-1:1];
  assign agent_rsp_valid_o  = home_rsp_valid[Agents-1:1];
  assign agent_rsp_flit_o   = home_rsp_flit[Agents-1:1];
  assign agent_rsp_par_o    = home_rsp_par[Agents-1:1];
  assign agent_dato_valid_o = home_dato_valid[Agents-1:1];
  assign agent_dato_hdr_o   = home_dato_hdr[Agents-1:1];
  assign agent_dato_hpar_o  = home_dato_hpar[Agents-1:1];
  assign agent_dato_data_o  = home_dato_data[Agents-1:1];
  assign agent_dato_dpar_o  = home_dato_dpar[Agents-1:1];
  assign agent_link_ack_o   = home_link_ack[Agents-1:1];

  // BRIDGE WITH ITS PIN HARNESS
  tb_x1 u_bridge (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awlock    (s_axi_awlock),
      .s_axi_awcache   (s_axi_awcache),
      .s_axi_awprot    (s_axi_awprot),
      .s_axi_awqos     (s_axi_awqos),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bpar      (s_axi_bpar),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arlock    (s_axi_arlock),
      .s_axi_arcache   (s_axi_arcache),
      .s_axi_arprot    (s_axi_arprot),
      .s_axi_arqos     (s_axi_arqos),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rdata_par (s_axi_rdata_par),
      .s_axi_rctl_par  (s_axi_rctl_par),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .inj_awaddr_par  (inj_awaddr_par),
      .inj_awctl_par   (inj_awctl_par),
      .inj_aw_index    (inj_aw_index),
      .inj_wdata_par   (inj_wdata_par),
      .inj_wstrb_par   (inj_wstrb_par),
      .inj_wlast_par   (inj_wlast_par),
      .inj_w_index     (inj_w_index),
      .inj_araddr_par  (inj_araddr_par),
      .inj_arctl_par   (inj_arctl_par),
      .inj_ar_index    (inj_ar_index),
      .aw_count        (aw_count),
      .w_count         (w_count),
      .ar_count        (ar_count),
      .b_par_bad       (b_par_bad),
      .r_dpar_bad      (r_dpar_bad),
      .r_cpar_bad      (r_cpar_bad),
      .proto_bad       (proto_bad),
      .clear_flags     (clear_flags),
      .fab_req_valid_o (fab_req_valid_o),
      .fab_req_flit_o  (fab_req_flit_o),
      .fab_req_par_o   (fab_req_par_o),
      .fab_req_crd_i   (fab_req_crd_i),
      .fab_dato_valid_o(fab_dato_valid_o),
      .fab_dato_hdr_o  (fab_dato_hdr_o),
      .fab_dato_hpar_o (fab_dato_hpar_o),
      .fab_dato_data_o (fab_dato_data_o),
      .fab_dato_dpar_o (fab_dato_dpar_o),
      .fab_dato_crd_i  (fab_dato_crd_i),
      .fab_srsp_valid_o(fab_srsp_valid_o),
      .fab_srsp_flit_o (fab_srsp_flit_o),
      .fab_srsp_par_o  (fab_srsp_par_o),
      .fab_srsp_crd_i  (fab_srsp_crd_i),
      .fab_snp_valid_i (fab_snp_valid_i),
      .fab_snp_flit_i  (fab_snp_flit_i),
      .fab_snp_par_i   (fab_snp_par_i),
      .fab_snp_crd_o   (fab_snp_crd_o),
      .fab_rsp_valid_i (fab_rsp_valid_i),
      .fab_rsp_flit_i  (fab_rsp_flit_i),
      .fab_rsp_par_i   (fab_rsp_par_i),
      .fab_rsp_crd_o   (fab_rsp_crd_o),
      .fab_dati_valid_i(fab_dati_valid_i),
      .fab_dati_hdr_i  (fab_dati_hdr_i),
      .fab_dati_hpar_i (fab_dati_hpar_i),
      .fab_dati_data_i (fab_dati_data_i),
      .fab_dati_dpar_i (fab_dati_dpar_i),
      .fab_dati_crd_o  (fab_dati_crd_o),
      .fab_link_req_o  (fab_link_req_o),
      .fab_link_ack_i  (fab_link_ack_i),
      .fault_irq_o     (fault_irq_o),
      .fault_fatal_o   (fault_fatal_o),
      .fault_event_o   (fault_event_o),
      .fault_code_o    (fault_code_o)
  );

  // HOME NODE
  ckb_hn #(
      .NumAgents(Agents)
  ) u_home (
      .clk_i             (clk),
      .rst_ni            (hn_rst_n),
      .agent_req_valid_i (home_req_valid),
      .agent_req_flit_i  (home_req_flit),
      .agent_req_par_i   (home_req_par),
      .agent_req_crd_o   (home_req_crd),
      .agent_dati_valid_i(home_dati_valid),
      .agent_dati_hdr_i  (home_dati_hdr),
      .agent_dati_hpar_i (home_dati_hpar),
      .agent_dati_data_i (home_dati_data),
      .agent_dati_dpar_i (home_dati_dpar),
      .agent_dati_crd_o  (home_dati_crd),
      .agent_srsp_valid_i(home_srsp_valid),
      .agent_srsp_flit_i (home_srsp_flit),
      .agent_srsp_par_i  (home_srsp_par),
      .agent_srsp_crd_o  (home_srsp_crd),
      .agent_snp_valid_o (home_snp_valid),
      .agent_snp_flit_o  (home_snp_flit),
      .agent_snp_par_o   (home_snp_par),
      .agent_snp_crd_i   (home_snp_crd),
      .agent_rsp_valid_o (home_rsp_valid),
      .agent_rsp_flit_o  (home_rsp_flit),
      .agent_rsp_par_o   (home_rsp_par),
      .agent_rsp_crd_i   (home_rsp_crd),
      .agent_dato_valid_o(home_dato_valid),
      .agent_dato_hdr_o  (home_dato_hdr),
      .agent_dato_hpar_o (home_dato_hpar),
      .agent_dato_data_o (home_dato_data),
      .agent_dato_dpar_o (home_dato_dpar),
      .agent_dato_crd_i  (home_dato_crd),
      .agent_link_req_i  (home_link_req),
      .agent_link_ack_o  (home_link_ack),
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
      .fault_irq_o       (hn_fault_irq_o),
      .fault_fatal_o     (hn_fault_fatal_o),
      .fault_event_o     (hn_fault_event_o),
      .fault_code_o      (hn_fault_code_o)
  );

endmodule
