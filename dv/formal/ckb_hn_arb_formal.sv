// Proof harness of the ingress scheduler at three agents, with the queue heads and the table free.
module ckb_hn_arb_formal
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 3
) (
    input logic clk_i,

    input logic             [NumAgents-1:0] up_i,
    input logic             [NumAgents-1:0] acq_valid_i,
    input ckb_hn_req_t      [NumAgents-1:0] acq_i,
    input logic             [NumAgents-1:0] rel_valid_i,
    input ckb_hn_req_t      [NumAgents-1:0] rel_i,
    input logic             [NumAgents-1:0] lock_valid_i,
    input ckb_hn_lock_msg_t [NumAgents-1:0] lock_i,

    input ckb_hn_cfg_t                            cfg_i,
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_cap_next_i,
    input logic        [    ReqTrkW:0]            trk_free_i,
    input logic        [NumAgents-1:0][ReqTrkW:0] trk_count_i,
    input logic                                   wr_free_i,
    input logic        [   WrEntW-1:0]            wr_free_entry_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_cap_next_i,
    input logic        [NumAgents-1:0][ WrEntW:0] wr_count_i,
    input logic                                   lock_msg_ready_i,
    input logic                                   rel_room_i
);

  // The range and lock window hold from the first cycle on, and the caps are free
  ckb_hn_cfg_t held, held_q;

  assign held = cfg_i;

  always_ff @(posedge clk_i) begin
    held_q <= held;
  end

  always_comb begin
    assume (held == held_q);
  end

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // SCHEDULER
  logic [NumAgents-1:0] acq_ready_o, rel_ready_o, lock_ready_o;
  logic [WrEntW-1:0] rel_entry_o, adm_rel_entry_o;
  logic adm_acq_valid_o, adm_rel_valid_o, lock_msg_valid_o;
  ckb_hn_req_t adm_acq_o, adm_rel_o;
  ckb_hn_lock_msg_t lock_msg_o;
  ckb_hn_fault_t fault_o;

  ckb_hn_arb #(
      .NumAgents(NumAgents)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .up_i            (up_i),
      .acq_valid_i     (acq_valid_i),
      .acq_i           (acq_i),
      .acq_ready_o     (acq_ready_o),
      .rel_valid_i     (rel_valid_i),
      .rel_i           (rel_i),
      .rel_ready_o     (rel_ready_o),
      .rel_entry_o     (rel_entry_o),
      .lock_valid_i    (lock_valid_i),
      .lock_i          (lock_i),
      .lock_ready_o    (lock_ready_o),
      .cfg_i           (cfg_i),
      .trk_cap_next_i  (trk_cap_next_i),
      .trk_free_i      (trk_free_i),
      .trk_count_i     (trk_count_i),
      .wr_free_i       (wr_free_i),
      .wr_free_entry_i (wr_free_entry_i),
      .wr_cap_next_i   (wr_cap_next_i),
      .wr_count_i      (wr_count_i),
      .adm_acq_valid_o (adm_acq_valid_o),
      .adm_acq_o       (adm_acq_o),
      .adm_rel_valid_o (adm_rel_valid_o),
      .adm_rel_o       (adm_rel_o),
      .adm_rel_entry_o (adm_rel_entry_o),
      .lock_msg_valid_o(lock_msg_valid_o),
      .lock_msg_o      (lock_msg_o),
      .lock_msg_ready_i(lock_msg_ready_i),
      .fault_o         (fault_o),
      .rel_room_i      (rel_room_i)
  );

  // TABLE STATE
  // Counts and caps stay within the table's sizes, and the trackers held plus the free ones make
  // up the table. A count rises only by the admission the table took in the cycle before.
  logic [NumAgents-1:0][ReqTrkW:0] trk_count_q;
  logic [NumAgents-1:0][ WrEntW:0] wr_count_q;
  logic [NumAgents-1:0] acq_adm_q, wl_adm_q;

  always_ff @(posedge clk_i) begin
    trk_count_q <= trk_count_i;
    wr_count_q  <= wr_count_i;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      acq_adm_q[a] <= adm_acq_valid_o && (adm_acq_o.agent == AgentW'(a));
      wl_adm_q[a] <= adm_rel_valid_o && (adm_rel_o.kind == KIND_WR_LINE) &&
          (adm_rel_o.agent == AgentW'(a));
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (rst_ni) begin
        assume (trk_count_i[a] <= trk_count_q[a] + (ReqTrkW + 1)'(acq_adm_q[a]));
        assume (wr_count_i[a] <= wr_count_q[a] + (WrEntW + 1)'(wl_adm_q[a]));
      end else begin
        assume (trk_count_i[a] == '0);
        assume (wr_count_i[a] == '0);
      end
    end
  end

  always_comb begin
    automatic int unsigned held_sum = 0;
    automatic int unsigned wr_sum = 0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      assume (trk_cap_next_i[a] <= (ReqTrkW + 1)'(NumReqTrk));
      assume (trk_count_i[a] <= (ReqTrkW + 1)'(NumReqTrk));
      assume (wr_cap_next_i[a] <= (WrEntW + 1)'(NumWrEnt));
      assume (wr_count_i[a] <= (WrEntW + 1)'(NumWrEnt));
      held_sum += 32'(trk_count_i[a]);
      wr_sum += 32'(wr_count_i[a]);
    end
    assume (held_sum + 32'(trk_free_i) == NumReqTrk);
    assume (wr_sum <= NumWrEnt);
    if (wr_sum == NumWrEnt) begin
      assume (!wr_free_i);
    end
  end

  // QUEUE HEADS
  // A head holds until it is taken, unless its agent's link goes down. The port sets the head's
  // agent field, and the kinds match their class.
  logic [NumAgents-1:0] acq_wait_q, rel_wait_q;
  ckb_hn_req_t [NumAgents-1:0] acq_q, rel_q;

  always_ff @(posedge clk_i) begin
    acq_wait_q <= acq_valid_i & ~acq_ready_o & up_i;
    rel_wait_q <= rel_valid_i & ~rel_ready_o & up_i;
    acq_q <= acq_i;
    rel_q <= rel_i;
  end

  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (acq_valid_i[a]) begin
        assume (acq_i[a].agent == AgentW'(a));
        assume (acq_i[a].kind inside {KIND_RD_ONCE, KIND_RD_SHARED, KIND_GET_OWN, KIND_RD_UNIQUE});
      end
      if (rel_valid_i[a]) begin
        assume (rel_i[a].agent == AgentW'(a));
        assume (rel_i[a].kind inside {KIND_WR_LINE, KIND_RELEASE});
      end
      if (rst_ni && acq_wait_q[a] && up_i[a]) begin
        assume (acq_valid_i[a] && (acq_i[a] == acq_q[a]));
      end
      if (rst_ni && rel_wait_q[a] && up_i[a]) begin
        assume (rel_valid_i[a] && (rel_i[a] == rel_q[a]));
      end
    end
  end

  // REACHABILITY
  c_all_admit :
  cover property (@(posedge clk_i)
      rst_ni && adm_acq_valid_o && adm_rel_valid_o && (u_arb.u_props.g_turn[2].acq_wait_q != '0));
  c_cap_full :
  cover property (@(posedge clk_i)
      rst_ni && acq_valid_i[0] && up_i[0] &&
      (u_arb.u_props.held[0] == 8'(u_arb.u_props.trk_cap[0])) &&
      (u_arb.u_props.trk_cap[0] != '0) && adm_acq_valid_o && (adm_acq_o.agent == '0));
  c_cap_below_held :
  cover property (@(posedge clk_i)
      rst_ni && acq_valid_i[0] && up_i[0] && (u_arb.u_props.trk_cap[0] != '0) &&
      (u_arb.u_props.held[0] > 8'(u_arb.u_props.trk_cap[0])));

endmodule
