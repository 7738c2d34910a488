// Burst table for the tracker proofs: every output is left free, so slot numbers and B traffic
// take any value the checks must survive.
module ckb_wr_btable
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumSlots = NumWrSlot
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ckb_slot_evt_t                       evt_i,
    output logic                                free_valid_o,
    output logic          [        WrSlotW-1:0] free_slot_o,
    output logic          [        WrSlotW-1:0] cur_slot_o       [NumPorts],
    input  ckb_line_end_t                       line_end_i,
    input  logic                                wack_valid_i,
    input  logic          [        WrSlotW-1:0] wack_slot_i,
    input  logic          [           DomW-1:0] wack_dom_i,
    input  logic          [           SeqW-1:0] wack_seq_i,
    input  logic                                wack_err_i,
    output logic                                wack_unexpected_o,
    input  logic                                force_i,
    input  logic                                out_busy_i,
    output logic          [       NumPorts-1:0] b_valid_o,
    input  logic          [       NumPorts-1:0] b_ready_i,
    output logic          [         AxiIdW-1:0] b_id_o           [NumPorts],
    output ckb_resp_e                           b_resp_o         [NumPorts],
    output ckb_obs_t                            obs_b_o,
    output logic          [       NumPorts-1:0] port_idle_o,
    input  logic                                tick_i,
    input  logic          [                7:0] timeout_limit_i,
    output logic                                to_valid_o,
    output logic          [        WrSlotW-1:0] to_idx_o,
    input  logic                                to_ack_i
);

  (* anyseq *) logic free_valid;
  (* anyseq *) logic [WrSlotW-1:0] free_slot;
  (* anyseq *) logic [WrSlotW-1:0] cur_slot[NumPorts];
  (* anyseq *) logic [NumPorts-1:0] b_valid;
  (* anyseq *) logic [AxiIdW-1:0] b_id[NumPorts];
  (* anyseq *) ckb_resp_e b_resp[NumPorts];
  (* anyseq *) ckb_obs_t obs_b;
  (* anyseq *) logic [NumPorts-1:0] port_idle;
  (* anyseq *) logic to_valid;
  (* anyseq *) logic [WrSlotW-1:0] to_idx;
  (* anyseq *) logic wack_unexpected;

  assign free_valid_o = free_valid;
  assign free_slot_o = free_slot;
  assign cur_slot_o = cur_slot;
  assign b_valid_o = b_valid;
  assign b_id_o = b_id;
  assign b_resp_o = b_resp;
  assign obs_b_o = obs_b;
  assign port_idle_o = port_idle;
  assign to_valid_o = to_valid;
  assign to_idx_o = to_idx;
  assign wack_unexpected_o = wack_unexpected;

endmodule
