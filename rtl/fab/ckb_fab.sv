// Fabric port: link bring-up, credits, REQ class priority, header parity and inbound checks.
module ckb_fab
  import ckb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,

    // REQ OUT
    output logic                        fab_req_valid_o,
    output logic       [    FlitW-1:0]  fab_req_flit_o,
    output logic       [FlitBytes-1:0]  fab_req_par_o,
    input  logic       [          1:0]  fab_req_crd_i,    // bit 0 acquire class, bit 1 release class

    // DAT OUT
    output logic                        fab_dato_valid_o,
    output logic       [  DatHdrW-1:0]  fab_dato_hdr_o,
    output logic       [DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic       [    HalfW-1:0]  fab_dato_data_o,
    output logic       [HalfBytes-1:0]  fab_dato_dpar_o,
    input  logic                        fab_dato_crd_i,

    // SRSP OUT
    output logic                        fab_srsp_valid_o,
    output logic       [    FlitW-1:0]  fab_srsp_flit_o,
    output logic       [FlitBytes-1:0]  fab_srsp_par_o,
    input  logic                        fab_srsp_crd_i,

    // SNP IN
    input  logic                        fab_snp_valid_i,
    input  logic       [    FlitW-1:0]  fab_snp_flit_i,
    input  logic       [FlitBytes-1:0]  fab_snp_par_i,
    output logic                        fab_snp_crd_o,

    // RSP IN
    input  logic                        fab_rsp_valid_i,
    input  logic       [    FlitW-1:0]  fab_rsp_flit_i,
    input  logic       [FlitBytes-1:0]  fab_rsp_par_i,
    output logic                        fab_rsp_crd_o,

    // DAT IN
    input  logic                        fab_dati_valid_i,
    input  logic       [  DatHdrW-1:0]  fab_dati_hdr_i,
    input  logic       [DatHdrBytes-1:0] fab_dati_hpar_i,
    input  logic       [    HalfW-1:0]  fab_dati_data_i,
    input  logic       [HalfBytes-1:0]  fab_dati_dpar_i,
    output logic                        fab_dati_crd_o,

    // LINK
    output logic                        fab_link_req_o,
    input  logic                        fab_link_ack_i,
    input  logic                        link_en_i,        // low takes the link down
    output logic                        link_up_o,

    // ENGINE SIDE, OUTBOUND
    input  logic                        wr_acq_valid_i,
    output logic                        wr_acq_ready_o,
    input  ckb_flit_t                   wr_acq_flit_i,
    input  logic       [AddrBytes-1:0]  wr_acq_apar_i,
    input  logic                        rd_acq_valid_i,
    output logic                        rd_acq_ready_o,
    input  ckb_flit_t                   rd_acq_flit_i,
    input  logic       [AddrBytes-1:0]  rd_acq_apar_i,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  ckb_flit_t                   rel_flit_i,
    input  logic       [AddrBytes-1:0]  rel_apar_i,
    input  logic                        dato_valid_i,
    output logic                        dato_ready_o,
    input  ckb_dat_hdr_t                dato_hdr_i,
    input  logic       [    HalfW-1:0]  dato_data_i,
    input  logic       [HalfBytes-1:0]  dato_par_i,
    input  logic                        srsp_valid_i,
    output logic                        srsp_ready_o,
    input  ckb_flit_t                   srsp_flit_i,
    output logic       [     CrdW-1:0]  rel_crd_o,
    output logic       [     CrdW-1:0]  dat_crd_o,

    // ENGINE SIDE, INBOUND
    output logic                        rsp_valid_o,
    output ckb_flit_t                   rsp_flit_o,
    output logic                        snp_valid_o,
    input  logic                        snp_ready_i,
    output ckb_flit_t                   snp_flit_o,
    output logic                        dati_valid_o,
    output ckb_dat_hdr_t                dati_hdr_o,
    output logic       [    HalfW-1:0]  dati_data_o,
    output logic       [HalfBytes-1:0]  dati_par_o,
    output logic                        dati_perr_o,

    // SAFETY
    output ckb_fault_t [          5:0]  fault_o,
    input  ckb_inj_t                    inj_i,
    output logic                        inj_fire_o,
    output ckb_obs_t                    obs_wrline_o,     // write-line sent
    output ckb_obs_t                    obs_wack_o        // write-ack taken
);

endmodule
