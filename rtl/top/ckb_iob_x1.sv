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

endmodule
