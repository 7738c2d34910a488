// Reconfiguration and safe-state controller.
module ckb_ctrl
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    // REGISTERS
    input  ckb_port_cfg_t [NumPorts-1:0]    shadow_cfg_i,
    input  logic       [     NumPorts-1:0]  shadow_written_i,
    output logic       [     NumPorts-1:0]  shadow_taken_o,
    input  ckb_glb_cfg_t                    glb_cfg_i,
    input  logic                            apply_i,
    input  logic                            flush_i,
    input  logic                            resume_i,
    output ckb_state_e                      state_o,
    output ckb_apply_e                      apply_status_o,

    // ACTIVE CONFIGURATION
    output ckb_port_cfg_t [NumPorts-1:0]    active_cfg_o,

    // PORTS AND ENGINES
    output logic       [     NumPorts-1:0]  accept_en_o,
    output logic                            safe_o,
    output logic                            flush_o,
    output logic                            flush_force_o,
    input  logic       [     NumPorts-1:0]  fe_idle_i,
    input  logic       [     NumPorts-1:0]  wr_port_idle_i,
    input  logic       [     NumPorts-1:0]  rd_port_idle_i,
    input  logic                            wr_flush_done_i,
    input  logic                            rd_flush_done_i,
    output logic                            link_en_o,
    input  logic                            link_up_i,

    // SAFETY
    input  logic                            fatal_i,
    input  logic                            forced_end_i,
    output ckb_fault_t                      fault_o
);

endmodule
