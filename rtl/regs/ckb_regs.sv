// APB4 register file: shadow configuration, commands, status, fault log and injection.
module ckb_regs
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned ApbAddrW = 12
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    // APB
    input  logic       [     ApbAddrW-1:0]  paddr_i,
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic       [             31:0]  pwdata_i,
    input  logic       [              3:0]  pstrb_i,
    input  logic       [              2:0]  pprot_i,
    output logic                            pready_o,
    output logic       [             31:0]  prdata_o,
    output logic                            pslverr_o,

    // CONFIGURATION
    output ckb_port_cfg_t [NumPorts-1:0]    shadow_cfg_o,
    output logic       [     NumPorts-1:0]  shadow_written_o,   // written since the last transfer
    input  logic       [     NumPorts-1:0]  shadow_taken_i,     // transfer done, clear written
    input  ckb_port_cfg_t [NumPorts-1:0]    active_cfg_i,
    output ckb_glb_cfg_t                    glb_cfg_o,

    // COMMANDS
    output logic                            apply_o,
    output logic                            flush_o,
    output logic                            resume_o,
    output logic       [       NumDom-1:0]  dom_fail_clr_o,

    // STATUS
    input  ckb_state_e                      state_i,
    input  ckb_apply_e                      apply_status_i,
    input  logic                            link_up_i,
    input  logic                            forced_end_i,
    input  logic       [       NumDom-1:0]  dom_failed_i,

    // FAULTS
    output logic       [NumFaultCodes-1:0]  fault_clr_o,
    output logic       [NumFaultCodes-1:0]  fault_promote_o,
    output logic       [NumFaultCodes-1:0]  fault_irq_en_o,
    output logic                            inj_arm_o,
    output ckb_inj_point_e                  inj_point_o,
    output logic       [              8:0]  inj_bit_o,
    input  logic       [NumFaultCodes-1:0]  fault_status_i,
    input  ckb_fault_t                      fault_first_i,
    input  logic                            inj_armed_i
);

endmodule
