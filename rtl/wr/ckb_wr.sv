// Write engine: ordering tracker, line trackers, write buffer, commit, snoops and the write burst table.
module ckb_wr
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumTrk = NumWrTrk
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,

    // LINES FROM THE FRONT ENDS
    input  logic                        wline_valid_i,
    output logic                        wline_ready_o,
    input  ckb_wline_t                  wline_i,

    // B PER PORT
    output logic       [NumPorts-1:0]   b_valid_o,
    input  logic       [NumPorts-1:0]   b_ready_i,
    output logic       [  AxiIdW-1:0]   b_id_o     [NumPorts],
    output ckb_resp_e                   b_resp_o   [NumPorts],

    // FABRIC
    output logic                        acq_valid_o,  // get-ownership
    input  logic                        acq_ready_i,
    output ckb_flit_t                   acq_flit_o,
    output logic       [AddrBytes-1:0]  acq_apar_o,
    output logic                        rel_valid_o,  // write-line and release
    input  logic                        rel_ready_i,
    output ckb_flit_t                   rel_flit_o,
    output logic       [AddrBytes-1:0]  rel_apar_o,
    output logic                        dato_valid_o,
    input  logic                        dato_ready_i,
    output ckb_dat_hdr_t                dato_hdr_o,
    output logic       [    HalfW-1:0]  dato_data_o,
    output logic       [HalfBytes-1:0]  dato_par_o,
    input  logic       [     CrdW-1:0]  rel_crd_i,    // free release-class credits
    input  logic       [     CrdW-1:0]  dat_crd_i,    // free DAT out credits
    input  logic                        rsp_valid_i,  // grant or write-ack, always taken
    input  ckb_flit_t                   rsp_flit_i,
    input  logic                        snp_valid_i,
    output logic                        snp_ready_o,
    input  ckb_flit_t                   snp_flit_i,
    output logic                        srsp_valid_o,
    input  logic                        srsp_ready_i,
    output ckb_flit_t                   srsp_flit_o,

    // CONFIGURATION AND CONTROL
    input  ckb_dmode_e [NumPorts-1:0]   dmode_i,
    input  logic       [         3:0]   retry_max_i,
    input  logic                        link_up_i,
    input  logic                        flush_i,
    input  logic                        flush_force_i,
    output logic                        flush_done_o,  // no busy tracker but parked, nothing owned or outstanding
    output logic       [NumPorts-1:0]   port_idle_o,   // no write burst slot busy
    output logic       [  NumDom-1:0]   dom_failed_o,
    input  logic       [  NumDom-1:0]   dom_fail_clr_i,

    // SAFETY
    input  logic                        tick_i,
    input  logic       [         7:0]   timeout_limit_i,
    output ckb_fault_t [         3:0]   fault_o,
    input  ckb_inj_t                    inj_i,
    output logic                        inj_fire_o,
    output ckb_obs_t                    obs_b_o         // B handshake, txn is the burst slot
);

endmodule
