// I/O-coherence bridge with one 256-bit AXI4 port and 64 IDs.
module ckb_iob_x1
  import ckb_pkg::*;
#(
    localparam int unsigned DataW = 256,
    localparam int unsigned IdW = 6,
    localparam int unsigned StrbW = DataW / 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,

    // AXI4 AW
    input  logic                         s_awvalid_i,
    output logic                         s_awready_o,
    input  logic [              IdW-1:0] s_awid_i,
    input  logic [            AddrW-1:0] s_awaddr_i,
    input  logic [          AxiLenW-1:0] s_awlen_i,
    input  logic [                  2:0] s_awsize_i,
    input  logic [                  1:0] s_awburst_i,
    input  logic                         s_awlock_i,
    input  logic [                  3:0] s_awcache_i,
    input  logic [                  2:0] s_awprot_i,
    input  logic [                  3:0] s_awqos_i,
    input  logic [        AddrBytes-1:0] s_awaddr_par_i,
    input  logic [      AxiCtlBytes-1:0] s_awctl_par_i,

    // AXI4 W
    input  logic                         s_wvalid_i,
    output logic                         s_wready_o,
    input  logic [            DataW-1:0] s_wdata_i,
    input  logic [            StrbW-1:0] s_wstrb_i,
    input  logic                         s_wlast_i,
    input  logic [            StrbW-1:0] s_wdata_par_i,
    input  logic [          StrbW/8-1:0] s_wstrb_par_i,
    input  logic                         s_wlast_par_i,

    // AXI4 B
    output logic                         s_bvalid_o,
    input  logic                         s_bready_i,
    output logic [              IdW-1:0] s_bid_o,
    output logic [                  1:0] s_bresp_o,
    output logic [                  1:0] s_bpar_o,

    // AXI4 AR
    input  logic                         s_arvalid_i,
    output logic                         s_arready_o,
    input  logic [              IdW-1:0] s_arid_i,
    input  logic [            AddrW-1:0] s_araddr_i,
    input  logic [          AxiLenW-1:0] s_arlen_i,
    input  logic [                  2:0] s_arsize_i,
    input  logic [                  1:0] s_arburst_i,
    input  logic                         s_arlock_i,
    input  logic [                  3:0] s_arcache_i,
    input  logic [                  2:0] s_arprot_i,
    input  logic [                  3:0] s_arqos_i,
    input  logic [        AddrBytes-1:0] s_araddr_par_i,
    input  logic [      AxiCtlBytes-1:0] s_arctl_par_i,

    // AXI4 R
    output logic                         s_rvalid_o,
    input  logic                         s_rready_i,
    output logic [              IdW-1:0] s_rid_o,
    output logic [            DataW-1:0] s_rdata_o,
    output logic [                  1:0] s_rresp_o,
    output logic                         s_rlast_o,
    output logic [            StrbW-1:0] s_rdata_par_o,
    output logic [                  1:0] s_rctl_par_o,

    // APB4
    input  logic [                 11:0] paddr_i,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [                 31:0] pwdata_i,
    input  logic [                  3:0] pstrb_i,
    input  logic [                  2:0] pprot_i,
    output logic                         pready_o,
    output logic [                 31:0] prdata_o,
    output logic                         pslverr_o,

    // FABRIC REQ
    output logic                         fab_req_valid_o,
    output logic [            FlitW-1:0] fab_req_flit_o,
    output logic [        FlitBytes-1:0] fab_req_par_o,
    input  logic [                  1:0] fab_req_crd_i,

    // FABRIC DAT OUT
    output logic                         fab_dato_valid_o,
    output logic [          DatHdrW-1:0] fab_dato_hdr_o,
    output logic [      DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic [            HalfW-1:0] fab_dato_data_o,
    output logic [        HalfBytes-1:0] fab_dato_dpar_o,
    input  logic                         fab_dato_crd_i,

    // FABRIC SRSP
    output logic                         fab_srsp_valid_o,
    output logic [            FlitW-1:0] fab_srsp_flit_o,
    output logic [        FlitBytes-1:0] fab_srsp_par_o,
    input  logic                         fab_srsp_crd_i,

    // FABRIC SNP
    input  logic                         fab_snp_valid_i,
    input  logic [            FlitW-1:0] fab_snp_flit_i,
    input  logic [        FlitBytes-1:0] fab_snp_par_i,
    output logic                         fab_snp_crd_o,

    // FABRIC RSP
    input  logic                         fab_rsp_valid_i,
    input  logic [            FlitW-1:0] fab_rsp_flit_i,
    input  logic [        FlitBytes-1:0] fab_rsp_par_i,
    output logic                         fab_rsp_crd_o,

    // FABRIC DAT IN
    input  logic                         fab_dati_valid_i,
    input  logic [          DatHdrW-1:0] fab_dati_hdr_i,
    input  logic [      DatHdrBytes-1:0] fab_dati_hpar_i,
    input  logic [            HalfW-1:0] fab_dati_data_i,
    input  logic [        HalfBytes-1:0] fab_dati_dpar_i,
    output logic                         fab_dati_crd_o,

    // FABRIC LINK
    output logic                         fab_link_req_o,
    input  logic                         fab_link_ack_i,

    // FAULTS
    output logic                         fault_irq_o,
    output logic                         fault_fatal_o,
    output logic                         fault_event_o,
    output logic [       FaultCodeW-1:0] fault_code_o
);

  // ONE-PORT ARRAYS
  logic [              IdW-1:0] s_awid_in[1];
  logic [            AddrW-1:0] s_awaddr_in[1];
  logic [          AxiLenW-1:0] s_awlen_in[1];
  logic [                  2:0] s_awsize_in[1];
  logic [                  1:0] s_awburst_in[1];
  logic [                  3:0] s_awcache_in[1];
  logic [                  2:0] s_awprot_in[1];
  logic [                  3:0] s_awqos_in[1];
  logic [        AddrBytes-1:0] s_awaddr_par_in[1];
  logic [      AxiCtlBytes-1:0] s_awctl_par_in[1];
  logic [            DataW-1:0] s_wdata_in[1];
  logic [            StrbW-1:0] s_wstrb_in[1];
  logic [            StrbW-1:0] s_wdata_par_in[1];
  logic [          StrbW/8-1:0] s_wstrb_par_in[1];
  logic [              IdW-1:0] s_bid_out[1];
  logic [                  1:0] s_bresp_out[1];
  logic [                  1:0] s_bpar_out[1];
  logic [              IdW-1:0] s_arid_in[1];
  logic [            AddrW-1:0] s_araddr_in[1];
  logic [          AxiLenW-1:0] s_arlen_in[1];
  logic [                  2:0] s_arsize_in[1];
  logic [                  1:0] s_arburst_in[1];
  logic [                  3:0] s_arcache_in[1];
  logic [                  2:0] s_arprot_in[1];
  logic [                  3:0] s_arqos_in[1];
  logic [        AddrBytes-1:0] s_araddr_par_in[1];
  logic [      AxiCtlBytes-1:0] s_arctl_par_in[1];
  logic [              IdW-1:0] s_rid_out[1];
  logic [            DataW-1:0] s_rdata_out[1];
  logic [                  1:0] s_rresp_out[1];
  logic [            StrbW-1:0] s_rdata_par_out[1];
  logic [                  1:0] s_rctl_par_out[1];

  assign s_awid_in[0] = s_awid_i;
  assign s_awaddr_in[0] = s_awaddr_i;
  assign s_awlen_in[0] = s_awlen_i;
  assign s_awsize_in[0] = s_awsize_i;
  assign s_awburst_in[0] = s_awburst_i;
  assign s_awcache_in[0] = s_awcache_i;
  assign s_awprot_in[0] = s_awprot_i;
  assign s_awqos_in[0] = s_awqos_i;
  assign s_awaddr_par_in[0] = s_awaddr_par_i;
  assign s_awctl_par_in[0] = s_awctl_par_i;
  assign s_wdata_in[0] = s_wdata_i;
  assign s_wstrb_in[0] = s_wstrb_i;
  assign s_wdata_par_in[0] = s_wdata_par_i;
  assign s_wstrb_par_in[0] = s_wstrb_par_i;
  assign s_bid_o = s_bid_out[0];
  assign s_bresp_o = s_bresp_out[0];
  assign s_bpar_o = s_bpar_out[0];
  assign s_arid_in[0] = s_arid_i;
  assign s_araddr_in[0] = s_araddr_i;
  assign s_arlen_in[0] = s_arlen_i;
  assign s_arsize_in[0] = s_arsize_i;
  assign s_arburst_in[0] = s_arburst_i;
  assign s_arcache_in[0] = s_arcache_i;
  assign s_arprot_in[0] = s_arprot_i;
  assign s_arqos_in[0] = s_arqos_i;
  assign s_araddr_par_in[0] = s_araddr_par_i;
  assign s_arctl_par_in[0] = s_arctl_par_i;
  assign s_rid_o = s_rid_out[0];
  assign s_rdata_o = s_rdata_out[0];
  assign s_rresp_o = s_rresp_out[0];
  assign s_rdata_par_o = s_rdata_par_out[0];
  assign s_rctl_par_o = s_rctl_par_out[0];

  // CORE
  ckb_iob_core #(
      .NumPorts(1),
      .DataW   (DataW),
      .IdW     (IdW)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_awvalid_i     (s_awvalid_i),
      .s_awready_o     (s_awready_o),
      .s_awid_i        (s_awid_in),
      .s_awaddr_i      (s_awaddr_in),
      .s_awlen_i       (s_awlen_in),
      .s_awsize_i      (s_awsize_in),
      .s_awburst_i     (s_awburst_in),
      .s_awlock_i      (s_awlock_i),
      .s_awcache_i     (s_awcache_in),
      .s_awprot_i      (s_awprot_in),
      .s_awqos_i       (s_awqos_in),
      .s_awaddr_par_i  (s_awaddr_par_in),
      .s_awctl_par_i   (s_awctl_par_in),
      .s_wvalid_i      (s_wvalid_i),
      .s_wready_o      (s_wready_o),
      .s_wdata_i       (s_wdata_in),
      .s_wstrb_i       (s_wstrb_in),
      .s_wlast_i       (s_wlast_i),
      .s_wdata_par_i   (s_wdata_par_in),
      .s_wstrb_par_i   (s_wstrb_par_in),
      .s_wlast_par_i   (s_wlast_par_i),
      .s_bvalid_o      (s_bvalid_o),
      .s_bready_i      (s_bready_i),
      .s_bid_o         (s_bid_out),
      .s_bresp_o       (s_bresp_out),
      .s_bpar_o        (s_bpar_out),
      .s_arvalid_i     (s_arvalid_i),
      .s_arready_o     (s_arready_o),
      .s_arid_i        (s_arid_in),
      .s_araddr_i      (s_araddr_in),
      .s_arlen_i       (s_arlen_in),
      .s_arsize_i      (s_arsize_in),
      .s_arburst_i     (s_arburst_in),
      .s_arlock_i      (s_arlock_i),
      .s_arcache_i     (s_arcache_in),
      .s_arprot_i      (s_arprot_in),
      .s_arqos_i       (s_arqos_in),
      .s_araddr_par_i  (s_araddr_par_in),
      .s_arctl_par_i   (s_arctl_par_in),
      .s_rvalid_o      (s_rvalid_o),
      .s_rready_i      (s_rready_i),
      .s_rid_o         (s_rid_out),
      .s_rdata_o       (s_rdata_out),
      .s_rresp_o       (s_rresp_out),
      .s_rlast_o       (s_rlast_o),
      .s_rdata_par_o   (s_rdata_par_out),
      .s_rctl_par_o    (s_rctl_par_out),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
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

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_fault_pins_known, {fault_irq_o, fault_fatal_o, fault_event_o})

endmodule
