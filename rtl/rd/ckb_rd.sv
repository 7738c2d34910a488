// Read engine: read trackers, read-once issue, reorder buffer and R return in AXI order per ID.
module ckb_rd
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumTrk = NumRdTrk
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,

    // PIECES FROM THE FRONT ENDS
    input  logic                        rline_valid_i,
    output logic                        rline_ready_o,
    input  ckb_rline_t                  rline_i,

    // R PER PORT
    output logic       [NumPorts-1:0]   r_valid_o,
    input  logic       [NumPorts-1:0]   r_ready_i,
    output logic       [  AxiIdW-1:0]   r_id_o     [NumPorts],
    output logic       [    HalfW-1:0]  r_data_o   [NumPorts],
    output logic       [HalfBytes-1:0]  r_par_o    [NumPorts],
    output ckb_resp_e                   r_resp_o   [NumPorts],
    output logic       [NumPorts-1:0]   r_last_o,
    output logic       [NumPorts-1:0]   r_upper_o,

    // FABRIC
    output logic                        acq_valid_o,  // read-once
    input  logic                        acq_ready_i,
    output ckb_flit_t                   acq_flit_o,
    output logic       [AddrBytes-1:0]  acq_apar_o,
    input  logic                        dati_valid_i, // always taken
    input  ckb_dat_hdr_t                dati_hdr_i,
    input  logic       [    HalfW-1:0]  dati_data_i,
    input  logic       [HalfBytes-1:0]  dati_par_i,
    input  logic                        dati_perr_i,  // data parity error seen at ingress

    // CONTROL
    input  logic                        flush_i,
    input  logic                        flush_force_i,
    output logic                        flush_done_o,
    output logic       [NumPorts-1:0]   port_idle_o,

    // SAFETY
    input  logic                        tick_i,
    input  logic       [         7:0]   timeout_limit_i,
    output ckb_fault_t [         1:0]   fault_o,
    input  ckb_inj_t                    inj_i,
    output logic                        inj_fire_o
);

endmodule
