// I/O-coherence bridge with four 128-bit AXI4 ports and 16 IDs per port.
module ckb_iob_x4
  import ckb_pkg::*;
#(
    localparam int unsigned NumPorts = 4,
    localparam int unsigned DataW = 128,
    localparam int unsigned IdW = 4,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // PORT 0 AW
    input  logic                   s0_awvalid_i,
    output logic                   s0_awready_o,
    input  logic [        IdW-1:0] s0_awid_i,
    input  logic [      AddrW-1:0] s0_awaddr_i,
    input  logic [    AxiLenW-1:0] s0_awlen_i,
    input  logic [            2:0] s0_awsize_i,
    input  logic [            1:0] s0_awburst_i,
    input  logic                   s0_awlock_i,
    input  logic [            3:0] s0_awcache_i,
    input  logic [            2:0] s0_awprot_i,
    input  logic [            3:0] s0_awqos_i,
    input  logic [  AddrBytes-1:0] s0_awaddr_par_i,
    input  logic [AxiCtlBytes-1:0] s0_awctl_par_i,

    // PORT 0 W
    input  logic               s0_wvalid_i,
    output logic               s0_wready_o,
    input  logic [  DataW-1:0] s0_wdata_i,
    input  logic [  StrbW-1:0] s0_wstrb_i,
    input  logic               s0_wlast_i,
    input  logic [  StrbW-1:0] s0_wdata_par_i,
    input  logic [StrbW/8-1:0] s0_wstrb_par_i,
    input  logic               s0_wlast_par_i,

    // PORT 0 B
    output logic           s0_bvalid_o,
    input  logic           s0_bready_i,
    output logic [IdW-1:0] s0_bid_o,
    output logic [    1:0] s0_bresp_o,
    output logic [    1:0] s0_bpar_o,

    // PORT 0 AR
    input  logic                   s0_arvalid_i,
    output logic                   s0_arready_o,
    input  logic [        IdW-1:0] s0_arid_i,
    input  logic [      AddrW-1:0] s0_araddr_i,
    input  logic [    AxiLenW-1:0] s0_arlen_i,
    input  logic [            2:0] s0_arsize_i,
    input  logic [            1:0] s0_arburst_i,
    input  logic                   s0_arlock_i,
    input  logic [            3:0] s0_arcache_i,
    input  logic [            2:0] s0_arprot_i,
    input  logic [            3:0] s0_arqos_i,
    input  logic [  AddrBytes-1:0] s0_araddr_par_i,
    input  logic [AxiCtlBytes-1:0] s0_arctl_par_i,

    // PORT 0 R
    output logic             s0_rvalid_o,
    input  logic             s0_rready_i,
    output logic [  IdW-1:0] s0_rid_o,
    output logic [DataW-1:0] s0_rdata_o,
    output logic [      1:0] s0_rresp_o,
    output logic             s0_rlast_o,
    output logic [StrbW-1:0] s0_rdata_par_o,
    output logic [      1:0] s0_rctl_par_o,

    // PORT 1 AW
    input  logic                   s1_awvalid_i,
    output logic                   s1_awready_o,
    input  logic [        IdW-1:0] s1_awid_i,
    input  logic [      AddrW-1:0] s1_awaddr_i,
    input  logic [    AxiLenW-1:0] s1_awlen_i,
    input  logic [            2:0] s1_awsize_i,
    input  logic [            1:0] s1_awburst_i,
    input  logic                   s1_awlock_i,
    input  logic [            3:0] s1_awcache_i,
    input  logic [            2:0] s1_awprot_i,
    input  logic [            3:0] s1_awqos_i,
    input  logic [  AddrBytes-1:0] s1_awaddr_par_i,
    input  logic [AxiCtlBytes-1:0] s1_awctl_par_i,

    // PORT 1 W
    input  logic               s1_wvalid_i,
    output logic               s1_wready_o,
    input  logic [  DataW-1:0] s1_wdata_i,
    input  logic [  StrbW-1:0] s1_wstrb_i,
    input  logic               s1_wlast_i,
    input  logic [  StrbW-1:0] s1_wdata_par_i,
    input  logic [StrbW/8-1:0] s1_wstrb_par_i,
    input  logic               s1_wlast_par_i,

    // PORT 1 B
    output logic           s1_bvalid_o,
    input  logic           s1_bready_i,
    output logic [IdW-1:0] s1_bid_o,
    output logic [    1:0] s1_bresp_o,
    output logic [    1:0] s1_bpar_o,

    // PORT 1 AR
    input  logic                   s1_arvalid_i,
    output logic                   s1_arready_o,
    input  logic [        IdW-1:0] s1_arid_i,
    input  logic [      AddrW-1:0] s1_araddr_i,
    input  logic [    AxiLenW-1:0] s1_arlen_i,
    input  logic [            2:0] s1_arsize_i,
    input  logic [            1:0] s1_arburst_i,
    input  logic                   s1_arlock_i,
    input  logic [            3:0] s1_arcache_i,
    input  logic [            2:0] s1_arprot_i,
    input  logic [            3:0] s1_arqos_i,
    input  logic [  AddrBytes-1:0] s1_araddr_par_i,
    input  logic [AxiCtlBytes-1:0] s1_arctl_par_i,

    // PORT 1 R
    output logic             s1_rvalid_o,
    input  logic             s1_rready_i,
    output logic [  IdW-1:0] s1_rid_o,
    output logic [DataW-1:0] s1_rdata_o,
    output logic [      1:0] s1_rresp_o,
    output logic             s1_rlast_o,
    output logic [StrbW-1:0] s1_rdata_par_o,
    output logic [      1:0] s1_rctl_par_o,

    // PORT 2 AW
    input  logic                   s2_awvalid_i,
    output logic                   s2_awready_o,
    input  logic [        IdW-1:0] s2_awid_i,
    input  logic [      AddrW-1:0] s2_awaddr_i,
    input  logic [    AxiLenW-1:0] s2_awlen_i,
    input  logic [            2:0] s2_awsize_i,
    input  logic [            1:0] s2_awburst_i,
    input  logic                   s2_awlock_i,
    input  logic [            3:0] s2_awcache_i,
    input  logic [            2:0] s2_awprot_i,
    input  logic [            3:0] s2_awqos_i,
    input  logic [  AddrBytes-1:0] s2_awaddr_par_i,
    input  logic [AxiCtlBytes-1:0] s2_awctl_par_i,

    // PORT 2 W
    input  logic               s2_wvalid_i,
    output logic               s2_wready_o,
    input  logic [  DataW-1:0] s2_wdata_i,
    input  logic [  StrbW-1:0] s2_wstrb_i,
    input  logic               s2_wlast_i,
    input  logic [  StrbW-1:0] s2_wdata_par_i,
    input  logic [StrbW/8-1:0] s2_wstrb_par_i,
    input  logic               s2_wlast_par_i,

    // PORT 2 B
    output logic           s2_bvalid_o,
    input  logic           s2_bready_i,
    output logic [IdW-1:0] s2_bid_o,
    output logic [    1:0] s2_bresp_o,
    output logic [    1:0] s2_bpar_o,

    // PORT 2 AR
    input  logic                   s2_arvalid_i,
    output logic                   s2_arready_o,
    input  logic [        IdW-1:0] s2_arid_i,
    input  logic [      AddrW-1:0] s2_araddr_i,
    input  logic [    AxiLenW-1:0] s2_arlen_i,
    input  logic [            2:0] s2_arsize_i,
    input  logic [            1:0] s2_arburst_i,
    input  logic                   s2_arlock_i,
    input  logic [            3:0] s2_arcache_i,
    input  logic [            2:0] s2_arprot_i,
    input  logic [            3:0] s2_arqos_i,
    input  logic [  AddrBytes-1:0] s2_araddr_par_i,
    input  logic [AxiCtlBytes-1:0] s2_arctl_par_i,

    // PORT 2 R
    output logic             s2_rvalid_o,
    input  logic             s2_rready_i,
    output logic [  IdW-1:0] s2_rid_o,
    output logic [DataW-1:0] s2_rdata_o,
    output logic [      1:0] s2_rresp_o,
    output logic             s2_rlast_o,
    output logic [StrbW-1:0] s2_rdata_par_o,
    output logic [      1:0] s2_rctl_par_o,

    // PORT 3 AW
    input  logic                   s3_awvalid_i,
    output logic                   s3_awready_o,
    input  logic [        IdW-1:0] s3_awid_i,
    input  logic [      AddrW-1:0] s3_awaddr_i,
    input  logic [    AxiLenW-1:0] s3_awlen_i,
    input  logic [            2:0] s3_awsize_i,
    input  logic [            1:0] s3_awburst_i,
    input  logic                   s3_awlock_i,
    input  logic [            3:0] s3_awcache_i,
    input  logic [            2:0] s3_awprot_i,
    input  logic [            3:0] s3_awqos_i,
    input  logic [  AddrBytes-1:0] s3_awaddr_par_i,
    input  logic [AxiCtlBytes-1:0] s3_awctl_par_i,

    // PORT 3 W
    input  logic               s3_wvalid_i,
    output logic               s3_wready_o,
    input  logic [  DataW-1:0] s3_wdata_i,
    input  logic [  StrbW-1:0] s3_wstrb_i,
    input  logic               s3_wlast_i,
    input  logic [  StrbW-1:0] s3_wdata_par_i,
    input  logic [StrbW/8-1:0] s3_wstrb_par_i,
    input  logic               s3_wlast_par_i,

    // PORT 3 B
    output logic           s3_bvalid_o,
    input  logic           s3_bready_i,
    output logic [IdW-1:0] s3_bid_o,
    output logic [    1:0] s3_bresp_o,
    output logic [    1:0] s3_bpar_o,

    // PORT 3 AR
    input  logic                   s3_arvalid_i,
    output logic                   s3_arready_o,
    input  logic [        IdW-1:0] s3_arid_i,
    input  logic [      AddrW-1:0] s3_araddr_i,
    input  logic [    AxiLenW-1:0] s3_arlen_i,
    input  logic [            2:0] s3_arsize_i,
    input  logic [            1:0] s3_arburst_i,
    input  logic                   s3_arlock_i,
    input  logic [            3:0] s3_arcache_i,
    input  logic [            2:0] s3_arprot_i,
    input  logic [            3:0] s3_arqos_i,
    input  logic [  AddrBytes-1:0] s3_araddr_par_i,
    input  logic [AxiCtlBytes-1:0] s3_arctl_par_i,

    // PORT 3 R
    output logic             s3_rvalid_o,
    input  logic             s3_rready_i,
    output logic [  IdW-1:0] s3_rid_o,
    output logic [DataW-1:0] s3_rdata_o,
    output logic [      1:0] s3_rresp_o,
    output logic             s3_rlast_o,
    output logic [StrbW-1:0] s3_rdata_par_o,
    output logic [      1:0] s3_rctl_par_o,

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

    // FABRIC REQ
    output logic                 fab_req_valid_o,
    output logic [    FlitW-1:0] fab_req_flit_o,
    output logic [FlitBytes-1:0] fab_req_par_o,
    input  logic [          1:0] fab_req_crd_i,

    // FABRIC DAT OUT
    output logic                   fab_dato_valid_o,
    output logic [    DatHdrW-1:0] fab_dato_hdr_o,
    output logic [DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic [      HalfW-1:0] fab_dato_data_o,
    output logic [  HalfBytes-1:0] fab_dato_dpar_o,
    input  logic                   fab_dato_crd_i,

    // FABRIC SRSP
    output logic                 fab_srsp_valid_o,
    output logic [    FlitW-1:0] fab_srsp_flit_o,
    output logic [FlitBytes-1:0] fab_srsp_par_o,
    input  logic                 fab_srsp_crd_i,

    // FABRIC SNP
    input  logic                 fab_snp_valid_i,
    input  logic [    FlitW-1:0] fab_snp_flit_i,
    input  logic [FlitBytes-1:0] fab_snp_par_i,
    output logic                 fab_snp_crd_o,

    // FABRIC RSP
    input  logic                 fab_rsp_valid_i,
    input  logic [    FlitW-1:0] fab_rsp_flit_i,
    input  logic [FlitBytes-1:0] fab_rsp_par_i,
    output logic                 fab_rsp_crd_o,

    // FABRIC DAT IN
    input  logic                   fab_dati_valid_i,
    input  logic [    DatHdrW-1:0] fab_dati_hdr_i,
    input  logic [DatHdrBytes-1:0] fab_dati_hpar_i,
    input  logic [      HalfW-1:0] fab_dati_data_i,
    input  logic [  HalfBytes-1:0] fab_dati_dpar_i,
    output logic                   fab_dati_crd_o,

    // FABRIC LINK
    output logic fab_link_req_o,
    input  logic fab_link_ack_i,

    // FAULTS
    output logic                  fault_irq_o,
    output logic                  fault_fatal_o,
    output logic                  fault_event_o,
    output logic [FaultCodeW-1:0] fault_code_o
);

  // PORT ARRAYS
  logic [NumPorts-1:0] s_awvalid_in;
  logic [NumPorts-1:0] s_awready_out;
  logic [IdW-1:0] s_awid_in[NumPorts];
  logic [AddrW-1:0] s_awaddr_in[NumPorts];
  logic [AxiLenW-1:0] s_awlen_in[NumPorts];
  logic [2:0] s_awsize_in[NumPorts];
  logic [1:0] s_awburst_in[NumPorts];
  logic [NumPorts-1:0] s_awlock_in;
  logic [3:0] s_awcache_in[NumPorts];
  logic [2:0] s_awprot_in[NumPorts];
  logic [3:0] s_awqos_in[NumPorts];
  logic [AddrBytes-1:0] s_awaddr_par_in[NumPorts];
  logic [AxiCtlBytes-1:0] s_awctl_par_in[NumPorts];
  logic [NumPorts-1:0] s_wvalid_in;
  logic [NumPorts-1:0] s_wready_out;
  logic [DataW-1:0] s_wdata_in[NumPorts];
  logic [StrbW-1:0] s_wstrb_in[NumPorts];
  logic [NumPorts-1:0] s_wlast_in;
  logic [StrbW-1:0] s_wdata_par_in[NumPorts];
  logic [StrbW/8-1:0] s_wstrb_par_in[NumPorts];
  logic [NumPorts-1:0] s_wlast_par_in;
  logic [NumPorts-1:0] s_bvalid_out;
  logic [NumPorts-1:0] s_bready_in;
  logic [IdW-1:0] s_bid_out[NumPorts];
  logic [1:0] s_bresp_out[NumPorts];
  logic [1:0] s_bpar_out[NumPorts];
  logic [NumPorts-1:0] s_arvalid_in;
  logic [NumPorts-1:0] s_arready_out;
  logic [IdW-1:0] s_arid_in[NumPorts];
  logic [AddrW-1:0] s_araddr_in[NumPorts];
  logic [AxiLenW-1:0] s_arlen_in[NumPorts];
  logic [2:0] s_arsize_in[NumPorts];
  logic [1:0] s_arburst_in[NumPorts];
  logic [NumPorts-1:0] s_arlock_in;
  logic [3:0] s_arcache_in[NumPorts];
  logic [2:0] s_arprot_in[NumPorts];
  logic [3:0] s_arqos_in[NumPorts];
  logic [AddrBytes-1:0] s_araddr_par_in[NumPorts];
  logic [AxiCtlBytes-1:0] s_arctl_par_in[NumPorts];
  logic [NumPorts-1:0] s_rvalid_out;
  logic [NumPorts-1:0] s_rready_in;
  logic [IdW-1:0] s_rid_out[NumPorts];
  logic [DataW-1:0] s_rdata_out[NumPorts];
  logic [1:0] s_rresp_out[NumPorts];
  logic [NumPorts-1:0] s_rlast_out;
  logic [StrbW-1:0] s_rdata_par_out[NumPorts];
  logic [1:0] s_rctl_par_out[NumPorts];

  assign s_awvalid_in = {s3_awvalid_i, s2_awvalid_i, s1_awvalid_i, s0_awvalid_i};
  assign s0_awready_o = s_awready_out[0];
  assign s1_awready_o = s_awready_out[1];
  assign s2_awready_o = s_awready_out[2];
  assign s3_awready_o = s_awready_out[3];
  assign s_awid_in[0] = s0_awid_i;
  assign s_awid_in[1] = s1_awid_i;
  assign s_awid_in[2] = s2_awid_i;
  assign s_awid_in[3] = s3_awid_i;
  assign s_awaddr_in[0] = s0_awaddr_i;
  assign s_awaddr_in[1] = s1_awaddr_i;
  assign s_awaddr_in[2] = s2_awaddr_i;
  assign s_awaddr_in[3] = s3_awaddr_i;
  assign s_awlen_in[0] = s0_awlen_i;
  assign s_awlen_in[1] = s1_awlen_i;
  assign s_awlen_in[2] = s2_awlen_i;
  assign s_awlen_in[3] = s3_awlen_i;
  assign s_awsize_in[0] = s0_awsize_i;
  assign s_awsize_in[1] = s1_awsize_i;
  assign s_awsize_in[2] = s2_awsize_i;
  assign s_awsize_in[3] = s3_awsize_i;
  assign s_awburst_in[0] = s0_awburst_i;
  assign s_awburst_in[1] = s1_awburst_i;
  assign s_awburst_in[2] = s2_awburst_i;
  assign s_awburst_in[3] = s3_awburst_i;
  assign s_awlock_in = {s3_awlock_i, s2_awlock_i, s1_awlock_i, s0_awlock_i};
  assign s_awcache_in[0] = s0_awcache_i;
  assign s_awcache_in[1] = s1_awcache_i;
  assign s_awcache_in[2] = s2_awcache_i;
  assign s_awcache_in[3] = s3_awcache_i;
  assign s_awprot_in[0] = s0_awprot_i;
  assign s_awprot_in[1] = s1_awprot_i;
  assign s_awprot_in[2] = s2_awprot_i;
  assign s_awprot_in[3] = s3_awprot_i;
  assign s_awqos_in[0] = s0_awqos_i;
  assign s_awqos_in[1] = s1_awqos_i;
  assign s_awqos_in[2] = s2_awqos_i;
  assign s_awqos_in[3] = s3_awqos_i;
  assign s_awaddr_par_in[0] = s0_awaddr_par_i;
  assign s_awaddr_par_in[1] = s1_awaddr_par_i;
  assign s_awaddr_par_in[2] = s2_awaddr_par_i;
  assign s_awaddr_par_in[3] = s3_awaddr_par_i;
  assign s_awctl_par_in[0] = s0_awctl_par_i;
  assign s_awctl_par_in[1] = s1_awctl_par_i;
  assign s_awctl_par_in[2] = s2_awctl_par_i;
  assign s_awctl_par_in[3] = s3_awctl_par_i;
  assign s_wvalid_in = {s3_wvalid_i, s2_wvalid_i, s1_wvalid_i, s0_wvalid_i};
  assign s0_wready_o = s_wready_out[0];
  assign s1_wready_o = s_wready_out[1];
  assign s2_wready_o = s_wready_out[2];
  assign s3_wready_o = s_wready_out[3];
  assign s_wdata_in[0] = s0_wdata_i;
  assign s_wdata_in[1] = s1_wdata_i;
  assign s_wdata_in[2] = s2_wdata_i;
  assign s_wdata_in[3] = s3_wdata_i;
  assign s_wstrb_in[0] = s0_wstrb_i;
  assign s_wstrb_in[1] = s1_wstrb_i;
  assign s_wstrb_in[2] = s2_wstrb_i;
  assign s_wstrb_in[3] = s3_wstrb_i;
  assign s_wlast_in = {s3_wlast_i, s2_wlast_i, s1_wlast_i, s0_wlast_i};
  assign s_wdata_par_in[0] = s0_wdata_par_i;
  assign s_wdata_par_in[1] = s1_wdata_par_i;
  assign s_wdata_par_in[2] = s2_wdata_par_i;
  assign s_wdata_par_in[3] = s3_wdata_par_i;
  assign s_wstrb_par_in[0] = s0_wstrb_par_i;
  assign s_wstrb_par_in[1] = s1_wstrb_par_i;
  assign s_wstrb_par_in[2] = s2_wstrb_par_i;
  assign s_wstrb_par_in[3] = s3_wstrb_par_i;
  assign s_wlast_par_in = {s3_wlast_par_i, s2_wlast_par_i, s1_wlast_par_i, s0_wlast_par_i};
  assign s0_bvalid_o = s_bvalid_out[0];
  assign s1_bvalid_o = s_bvalid_out[1];
  assign s2_bvalid_o = s_bvalid_out[2];
  assign s3_bvalid_o = s_bvalid_out[3];
  assign s_bready_in = {s3_bready_i, s2_bready_i, s1_bready_i, s0_bready_i};
  assign s0_bid_o = s_bid_out[0];
  assign s1_bid_o = s_bid_out[1];
  assign s2_bid_o = s_bid_out[2];
  assign s3_bid_o = s_bid_out[3];
  assign s0_bresp_o = s_bresp_out[0];
  assign s1_bresp_o = s_bresp_out[1];
  assign s2_bresp_o = s_bresp_out[2];
  assign s3_bresp_o = s_bresp_out[3];
  assign s0_bpar_o = s_bpar_out[0];
  assign s1_bpar_o = s_bpar_out[1];
  assign s2_bpar_o = s_bpar_out[2];
  assign s3_bpar_o = s_bpar_out[3];
  assign s_arvalid_in = {s3_arvalid_i, s2_arvalid_i, s1_arvalid_i, s0_arvalid_i};
  assign s0_arready_o = s_arready_out[0];
  assign s1_arready_o = s_arready_out[1];
  assign s2_arready_o = s_arready_out[2];
  assign s3_arready_o = s_arready_out[3];
  assign s_arid_in[0] = s0_arid_i;
  assign s_arid_in[1] = s1_arid_i;
  assign s_arid_in[2] = s2_arid_i;
  assign s_arid_in[3] = s3_arid_i;
  assign s_araddr_in[0] = s0_araddr_i;
  assign s_araddr_in[1] = s1_araddr_i;
  assign s_araddr_in[2] = s2_araddr_i;
  assign s_araddr_in[3] = s3_araddr_i;
  assign s_arlen_in[0] = s0_arlen_i;
  assign s_arlen_in[1] = s1_arlen_i;
  assign s_arlen_in[2] = s2_arlen_i;
  assign s_arlen_in[3] = s3_arlen_i;
  assign s_arsize_in[0] = s0_arsize_i;
  assign s_arsize_in[1] = s1_arsize_i;
  assign s_arsize_in[2] = s2_arsize_i;
  assign s_arsize_in[3] = s3_arsize_i;
  assign s_arburst_in[0] = s0_arburst_i;
  assign s_arburst_in[1] = s1_arburst_i;
  assign s_arburst_in[2] = s2_arburst_i;
  assign s_arburst_in[3] = s3_arburst_i;
  assign s_arlock_in = {s3_arlock_i, s2_arlock_i, s1_arlock_i, s0_arlock_i};
  assign s_arcache_in[0] = s0_arcache_i;
  assign s_arcache_in[1] = s1_arcache_i;
  assign s_arcache_in[2] = s2_arcache_i;
  assign s_arcache_in[3] = s3_arcache_i;
  assign s_arprot_in[0] = s0_arprot_i;
  assign s_arprot_in[1] = s1_arprot_i;
  assign s_arprot_in[2] = s2_arprot_i;
  assign s_arprot_in[3] = s3_arprot_i;
  assign s_arqos_in[0] = s0_arqos_i;
  assign s_arqos_in[1] = s1_arqos_i;
  assign s_arqos_in[2] = s2_arqos_i;
  assign s_arqos_in[3] = s3_arqos_i;
  assign s_araddr_par_in[0] = s0_araddr_par_i;
  assign s_araddr_par_in[1] = s1_araddr_par_i;
  assign s_araddr_par_in[2] = s2_araddr_par_i;
  assign s_araddr_par_in[3] = s3_araddr_par_i;
  assign s_arctl_par_in[0] = s0_arctl_par_i;
  assign s_arctl_par_in[1] = s1_arctl_par_i;
  assign s_arctl_par_in[2] = s2_arctl_par_i;
  assign s_arctl_par_in[3] = s3_arctl_par_i;
  assign s0_rvalid_o = s_rvalid_out[0];
  assign s1_rvalid_o = s_rvalid_out[1];
  assign s2_rvalid_o = s_rvalid_out[2];
  assign s3_rvalid_o = s_rvalid_out[3];
  assign s_rready_in = {s3_rready_i, s2_rready_i, s1_rready_i, s0_rready_i};
  assign s0_rid_o = s_rid_out[0];
  assign s1_rid_o = s_rid_out[1];
  assign s2_rid_o = s_rid_out[2];
  assign s3_rid_o = s_rid_out[3];
  assign s0_rdata_o = s_rdata_out[0];
  assign s1_rdata_o = s_rdata_out[1];
  assign s2_rdata_o = s_rdata_out[2];
  assign s3_rdata_o = s_rdata_out[3];
  assign s0_rresp_o = s_rresp_out[0];
  assign s1_rresp_o = s_rresp_out[1];
  assign s2_rresp_o = s_rresp_out[2];
  assign s3_rresp_o = s_rresp_out[3];
  assign s0_rlast_o = s_rlast_out[0];
  assign s1_rlast_o = s_rlast_out[1];
  assign s2_rlast_o = s_rlast_out[2];
  assign s3_rlast_o = s_rlast_out[3];
  assign s0_rdata_par_o = s_rdata_par_out[0];
  assign s1_rdata_par_o = s_rdata_par_out[1];
  assign s2_rdata_par_o = s_rdata_par_out[2];
  assign s3_rdata_par_o = s_rdata_par_out[3];
  assign s0_rctl_par_o = s_rctl_par_out[0];
  assign s1_rctl_par_o = s_rctl_par_out[1];
  assign s2_rctl_par_o = s_rctl_par_out[2];
  assign s3_rctl_par_o = s_rctl_par_out[3];

  // CORE
  ckb_iob_core #(
      .NumPorts(NumPorts),
      .DataW   (DataW),
      .IdW     (IdW)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_awvalid_i     (s_awvalid_in),
      .s_awready_o     (s_awready_out),
      .s_awid_i        (s_awid_in),
      .s_awaddr_i      (s_awaddr_in),
      .s_awlen_i       (s_awlen_in),
      .s_awsize_i      (s_awsize_in),
      .s_awburst_i     (s_awburst_in),
      .s_awlock_i      (s_awlock_in),
      .s_awcache_i     (s_awcache_in),
      .s_awprot_i      (s_awprot_in),
      .s_awqos_i       (s_awqos_in),
      .s_awaddr_par_i  (s_awaddr_par_in),
      .s_awctl_par_i   (s_awctl_par_in),
      .s_wvalid_i      (s_wvalid_in),
      .s_wready_o      (s_wready_out),
      .s_wdata_i       (s_wdata_in),
      .s_wstrb_i       (s_wstrb_in),
      .s_wlast_i       (s_wlast_in),
      .s_wdata_par_i   (s_wdata_par_in),
      .s_wstrb_par_i   (s_wstrb_par_in),
      .s_wlast_par_i   (s_wlast_par_in),
      .s_bvalid_o      (s_bvalid_out),
      .s_bready_i      (s_bready_in),
      .s_bid_o         (s_bid_out),
      .s_bresp_o       (s_bresp_out),
      .s_bpar_o        (s_bpar_out),
      .s_arvalid_i     (s_arvalid_in),
      .s_arready_o     (s_arready_out),
      .s_arid_i        (s_arid_in),
      .s_araddr_i      (s_araddr_in),
      .s_arlen_i       (s_arlen_in),
      .s_arsize_i      (s_arsize_in),
      .s_arburst_i     (s_arburst_in),
      .s_arlock_i      (s_arlock_in),
      .s_arcache_i     (s_arcache_in),
      .s_arprot_i      (s_arprot_in),
      .s_arqos_i       (s_arqos_in),
      .s_araddr_par_i  (s_araddr_par_in),
      .s_arctl_par_i   (s_arctl_par_in),
      .s_rvalid_o      (s_rvalid_out),
      .s_rready_i      (s_rready_in),
      .s_rid_o         (s_rid_out),
      .s_rdata_o       (s_rdata_out),
      .s_rresp_o       (s_rresp_out),
      .s_rlast_o       (s_rlast_out),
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
