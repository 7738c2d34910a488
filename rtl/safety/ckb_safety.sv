// Safety unit: fault collection and log, fault outputs, timeout prescaler, ordering watchdog, injection.
module ckb_safety
  import ckb_pkg::*;
#(
    parameter int unsigned NumSrc = 16,
    parameter int unsigned NumInj = 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    input  ckb_fault_t [NumSrc-1:0]         fault_i,
    input  ckb_obs_t                        obs_wrline_i,
    input  ckb_obs_t                        obs_wack_i,
    input  ckb_obs_t                        obs_b_i,

    // REGISTERS
    input  ckb_glb_cfg_t                    glb_cfg_i,
    input  logic       [NumFaultCodes-1:0]  status_clr_i,    // write one to clear
    input  logic       [NumFaultCodes-1:0]  promote_i,       // logged classes made fatal
    input  logic       [NumFaultCodes-1:0]  irq_en_i,
    input  logic                            inj_arm_i,
    input  ckb_inj_point_e                  inj_point_i,
    input  logic       [              8:0]  inj_bit_i,
    output logic       [NumFaultCodes-1:0]  status_o,
    output ckb_fault_t                      first_o,
    output logic                            inj_armed_o,

    // INJECTION
    output ckb_inj_t                        inj_o,
    input  logic       [       NumInj-1:0]  inj_fire_i,

    // CONTROL
    output logic                            tick_o,
    output logic                            fatal_o,         // level until cleared
    output logic                            forced_end_o,    // sticky until reset

    // FAULT PINS
    output logic                            fault_irq_o,
    output logic                            fault_fatal_o,
    output logic                            fault_event_o,
    output logic       [   FaultCodeW-1:0]  fault_code_o
);

endmodule
