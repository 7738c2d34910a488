// AXI4 front end of one port: ingress checks, windows, line split and assembly, B and R.
module ckb_fe
  import ckb_pkg::*;
#(
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW = 6,
    parameter int unsigned PortIdx = 0,
    localparam int unsigned StrbW = DataW / 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,

    // AW
    input  logic                      awvalid_i,
    output logic                      awready_o,
    input  logic [           IdW-1:0] awid_i,
    input  logic [         AddrW-1:0] awaddr_i,
    input  logic [       AxiLenW-1:0] awlen_i,
    input  logic [               2:0] awsize_i,
    input  logic [               1:0] awburst_i,
    input  logic                      awlock_i,
    input  logic [               3:0] awcache_i,
    input  logic [               2:0] awprot_i,
    input  logic [               3:0] awqos_i,
    input  logic [     AddrBytes-1:0] awaddr_par_i,
    input  logic [   AxiCtlBytes-1:0] awctl_par_i,

    // W
    input  logic                      wvalid_i,
    output logic                      wready_o,
    input  logic [         DataW-1:0] wdata_i,
    input  logic [         StrbW-1:0] wstrb_i,
    input  logic                      wlast_i,
    input  logic [         StrbW-1:0] wdata_par_i,
    input  logic [       StrbW/8-1:0] wstrb_par_i,
    input  logic                      wlast_par_i,

    // B
    output logic                      bvalid_o,
    input  logic                      bready_i,
    output logic [           IdW-1:0] bid_o,
    output logic [               1:0] bresp_o,
    output logic [               1:0] bpar_o,

    // AR
    input  logic                      arvalid_i,
    output logic                      arready_o,
    input  logic [           IdW-1:0] arid_i,
    input  logic [         AddrW-1:0] araddr_i,
    input  logic [       AxiLenW-1:0] arlen_i,
    input  logic [               2:0] arsize_i,
    input  logic [               1:0] arburst_i,
    input  logic                      arlock_i,
    input  logic [               3:0] arcache_i,
    input  logic [               2:0] arprot_i,
    input  logic [               3:0] arqos_i,
    input  logic [     AddrBytes-1:0] araddr_par_i,
    input  logic [   AxiCtlBytes-1:0] arctl_par_i,

    // R
    output logic                      rvalid_o,
    input  logic                      rready_i,
    output logic [           IdW-1:0] rid_o,
    output logic [         DataW-1:0] rdata_o,
    output logic [               1:0] rresp_o,
    output logic                      rlast_o,
    output logic [         StrbW-1:0] rdata_par_o,
    output logic [               1:0] rctl_par_o,

    // CONFIGURATION AND CONTROL
    input  ckb_port_cfg_t             cfg_i,
    input  logic                      accept_en_i,   // AW and AR acceptance
    input  logic                      safe_i,        // answer new bursts with SLVERR
    output logic                      idle_o,        // nothing accepted and unanswered

    // LINES TO THE ENGINES
    output logic                      wline_valid_o,
    input  logic                      wline_ready_i,
    output ckb_wline_t                wline_o,
    output logic                      rline_valid_o,
    input  logic                      rline_ready_i,
    output ckb_rline_t                rline_o,

    // RESPONSES FROM THE ENGINES
    input  logic                      b_valid_i,
    output logic                      b_ready_o,
    input  logic [        AxiIdW-1:0] b_id_i,
    input  ckb_resp_e                 b_resp_i,
    input  logic                      r_valid_i,
    output logic                      r_ready_o,
    input  logic [        AxiIdW-1:0] r_id_i,
    input  logic [         HalfW-1:0] r_data_i,      // one buffer row
    input  logic [     HalfBytes-1:0] r_par_i,
    input  ckb_resp_e                 r_resp_i,
    input  logic                      r_last_i,
    input  logic                      r_upper_i,     // 128-bit port: upper half of the row

    // SAFETY
    output ckb_fault_t [         3:0] fault_o,       // AW, W, AR, B and R egress
    input  ckb_inj_t                  inj_i,
    output logic                      inj_fire_o
);

endmodule
