// Transaction table of the home node: trackers, write entries, snoops, answers and their order.
module ckb_hn_trk
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
  import ckb_hn_trk_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        adm_acq_valid_i,
    input ckb_hn_req_t adm_acq_i,
    input logic        adm_rel_valid_i,
    input ckb_hn_req_t adm_rel_i,
    input logic [WrEntW-1:0] adm_rel_entry_i,

    output logic [ReqTrkW:0] trk_free_o,
    output logic [NumAgents-1:0][ReqTrkW:0] trk_count_o,
    output logic wr_free_o,
    output logic [WrEntW-1:0] wr_free_entry_o,
    output logic [NumAgents-1:0][WrEntW:0] wr_count_o,

    output logic           sf_req_valid_o,
    output ckb_hn_sf_req_t sf_req_o,
    input  logic           sf_req_ready_i,
    input  logic           sf_rsp_valid_i,
    input  ckb_hn_sf_rsp_t sf_rsp_i,
    output ckb_hn_way_hold_t [NumReqTrk-1:0] way_hold_o,

    output logic                 snp_valid_o,
    output logic    [AgentW-1:0] snp_agent_o,
    output ckb_hn_snp_t          snp_o,
    input  logic [NumAgents-1:0] snp_ready_i,
    input  logic [NumAgents-1:0] snp_room_i,

    input logic         [NumAgents-1:0] srsp_valid_i,
    input ckb_hn_srsp_t [NumAgents-1:0] srsp_i,

    output logic        [NumAgents-1:0] rsp_valid_o,
    output ckb_hn_rsp_t [NumAgents-1:0] rsp_o,
    input  logic        [NumAgents-1:0] rsp_ready_i,
    input  logic        [NumAgents-1:0] grant_sent_i,  // the port sent a grant, a cycle ago
    input  logic        [NumAgents-1:0] rsp_stall_i,   // the port holds no RSP credit
    input  logic        [NumAgents-1:0] rsp_wait_i,    // an answer at the port had no RSP credit

    output logic           mrd_valid_o,
    output ckb_hn_mem_rd_t mrd_o,
    input  logic           mrd_ready_i,
    input  logic               mrd_done_valid_i,
    input  logic [ReqTrkW-1:0] mrd_done_trk_i,
    input  logic [NumReqTrk-1:0] dat_wait_i,  // read data waits for its agent's DAT out credit

    output logic              mwr_valid_o,
    output ckb_hn_mem_wr_t    mwr_o,
    input  logic              mwr_ready_i,
    input  logic              mwr_done_valid_i,
    input  ckb_hn_mem_wdone_t mwr_done_i,

    input  logic [NumAgents-1:0] down_i,
    output logic [NumAgents-1:0] drained_o,

    input logic       tick_i,
    input logic [7:0] snp_timeout_i,

    output ckb_hn_fault_t fault_o,
    output logic          stale_event_o,
    output logic          refuse_event_o,

    output logic rel_room_o  // the release queue takes two more release-class messages
);

  localparam int unsigned AgentIdxW = (NumAgents > 1) ? $clog2(NumAgents) : 1;

  // LINK-DOWN, SNOOP ROOM AND CREDIT WAITS
  // The ports' snoop room and credit waits are registered here, so that the snoop pick and the
  // wait timers start from flops of this unit.
  logic [NumAgents-1:0] down_q;
  logic [NumAgents-1:0] snp_open_q;
  logic [NumAgents-1:0] rsp_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
      snp_open_q <= '0;
      rsp_wait_q <= '0;
    end else begin
      down_q <= down_i;
      snp_open_q <= snp_room_i;
      rsp_wait_q <= rsp_wait_i;
    end
  end

  // TRACKERS
  logic req_op_valid;
  ckb_hn_sf_req_t req_op;
  logic req_op_take;
  logic load_valid;
  logic [HnTrkW-1:0] load_tag;
  logic [NumAgents-1:0] load_todo;
  logic load_owner_valid;
  logic [AgentW-1:0] load_owner;
  logic [NumTrk-1:0] quiet;
  logic [NumTrk-1:0][LineAddrW-1:0] trk_laddr;
  logic applied_valid;
  logic [AgentW-1:0] applied_agent;
  logic [NumTrk-1:0] applied_hit;
  logic [NumTrk-1:0] snp_busy;
  logic [NumTrk-1:0][NumAgents-1:0] snp_ret;
  logic [NumAgents-1:0] room;
  logic grant_valid;
  logic [AgentW-1:0] grant_agent;
  ckb_hn_rsp_t grant;
  logic [LineAddrW-1:0] chk_laddr;
  logic chk_block;
  logic [NumReqTrk-1:0][NumAgents-1:0] held;

  ckb_hn_trk_req #(
      .NumAgents(NumAgents)
  ) u_req (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .down_i            (down_q),
      .adm_valid_i       (adm_acq_valid_i),
      .adm_i             (adm_acq_i),
      .trk_free_o        (trk_free_o),
      .trk_count_o       (trk_count_o),
      .drained_o         (drained_o),
      .op_valid_o        (req_op_valid),
      .op_o              (req_op),
      .op_take_i         (req_op_take),
      .sf_rsp_valid_i    (sf_rsp_valid_i),
      .sf_rsp_i          (sf_rsp_i),
      .way_hold_o        (way_hold_o),
      .load_valid_o      (load_valid),
      .load_tag_o        (load_tag),
      .load_todo_o       (load_todo),
      .load_owner_valid_o(load_owner_valid),
      .load_owner_o      (load_owner),
      .quiet_o           (quiet),
      .laddr_o           (trk_laddr),
      .applied_valid_o   (applied_valid),
      .applied_agent_o   (applied_agent),
      .applied_hit_o     (applied_hit),
      .snp_busy_i        (snp_busy),
      .snp_ret_i         (snp_ret),
      .room_i            (room),
      .grant_valid_o     (grant_valid),
      .grant_agent_o     (grant_agent),
      .grant_o           (grant),
      .grant_sent_i      (grant_sent_i),
      .rsp_stall_i       (rsp_stall_i),
      .rsp_wait_i        (rsp_wait_q),
      .dat_wait_i        (dat_wait_i),
      .held_o            (held),
      .mrd_valid_o       (mrd_valid_o),
      .mrd_o             (mrd_o),
      .mrd_ready_i       (mrd_ready_i),
      .mrd_done_valid_i  (mrd_done_valid_i),
      .mrd_done_trk_i    (mrd_done_trk_i),
      .mwr_done_valid_i  (mwr_done_valid_i),
      .chk_laddr_o       (chk_laddr),
      .chk_block_i       (chk_block)
  );

  // SNOOPS
  logic [NumAgents-1:0] tag_fault;
  logic [NumAgents-1:0] tmo_fault;

  ckb_hn_trk_snp #(
      .NumAgents(NumAgents)
  ) u_snp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .down_i            (down_q),
      .load_valid_i      (load_valid),
      .load_tag_i        (load_tag),
      .load_todo_i       (load_todo),
      .load_owner_valid_i(load_owner_valid),
      .load_owner_i      (load_owner),
      .quiet_i           (quiet),
      .laddr_i           (trk_laddr),
      .applied_valid_i   (applied_valid),
      .applied_agent_i   (applied_agent),
      .applied_hit_i     (applied_hit),
      .srsp_valid_i      (srsp_valid_i),
      .srsp_i            (srsp_i),
      .snp_valid_o       (snp_valid_o),
      .snp_agent_o       (snp_agent_o),
      .snp_o             (snp_o),
      .snp_ready_i       (snp_ready_i),
      .open_i            (snp_open_q),
      .busy_o            (snp_busy),
      .ret_o             (snp_ret),
      .held_i            (held),
      .rsp_wait_i        (rsp_wait_q),
      .tick_i            (tick_i),
      .timeout_i         (snp_timeout_i),
      .tag_fault_o       (tag_fault),
      .tmo_fault_o       (tmo_fault)
  );

  // WRITE ENTRIES
  logic wr_op_valid;
  ckb_hn_sf_req_t wr_op;
  logic wr_op_take;
  logic ack_valid;
  logic [AgentW-1:0] ack_agent;
  ckb_hn_rsp_t ack;
  logic stale_valid;
  logic [AgentW-1:0] stale_agent;

  ckb_hn_trk_wr #(
      .NumAgents(NumAgents)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .down_i          (down_q),
      .adm_valid_i     (adm_rel_valid_i),
      .adm_i           (adm_rel_i),
      .adm_entry_i     (adm_rel_entry_i),
      .wr_free_o       (wr_free_o),
      .wr_free_entry_o (wr_free_entry_o),
      .rel_room_o      (rel_room_o),
      .wr_count_o      (wr_count_o),
      .op_valid_o      (wr_op_valid),
      .op_o            (wr_op),
      .op_take_i       (wr_op_take),
      .sf_rsp_valid_i  (sf_rsp_valid_i),
      .sf_rsp_i        (sf_rsp_i),
      .mwr_valid_o     (mwr_valid_o),
      .mwr_o           (mwr_o),
      .mwr_ready_i     (mwr_ready_i),
      .mwr_done_valid_i(mwr_done_valid_i),
      .mwr_done_i      (mwr_done_i),
      .chk_laddr_i     (chk_laddr),
      .chk_block_o     (chk_block),
      .room_i          (room),
      .ack_valid_o     (ack_valid),
      .ack_agent_o     (ack_agent),
      .ack_o           (ack),
      .stale_valid_o   (stale_valid),
      .stale_agent_o   (stale_agent),
      .stale_event_o   (stale_event_o),
      .refuse_event_o  (refuse_event_o)
  );

  // FILTER OPERATIONS
  // SF_REL goes ahead of the trackers' operations, as it does at the filter. The trackers are
  // told that the slice is open to them, not that their offer was taken, because their offer's
  // valid comes late from the admission's line compare and each of their sources checks its own.
  logic slice_valid;
  logic slice_ready;
  ckb_hn_sf_req_t slice_op;

  assign slice_valid = wr_op_valid || req_op_valid;
  assign slice_op = wr_op_valid ? wr_op : req_op;
  assign wr_op_take = slice_ready && wr_op_valid;
  assign req_op_take = slice_ready && !wr_op_valid;

  ckb_skid #(
      .Width($bits(ckb_hn_sf_req_t))
  ) u_sf_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_valid),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_op),
      .out_valid_o(sf_req_valid_o),
      .out_ready_i(sf_req_ready_i),
      .out_data_o (sf_req_o)
  );

  // ANSWERS
  for (genvar a = 0; a < NumAgents; a++) begin : g_rspq
    ckb_hn_trk_rspq u_rspq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (down_q[a]),
        .grant_valid_i(grant_valid && (grant_agent == AgentW'(a))),
        .grant_i      (grant),
        .ack_valid_i  (ack_valid && (ack_agent == AgentW'(a))),
        .ack_i        (ack),
        .room_o       (room[a]),
        .rsp_valid_o  (rsp_valid_o[a]),
        .rsp_o        (rsp_o[a]),
        .rsp_ready_i  (rsp_ready_i[a])
    );
  end

  // FAULTS
  // Snoop tag and timeout faults wait as one bit per agent, stale messages in a queue. The two
  // take turns, so the queue drains while fatal reports are pending. A repeat of a waiting bit
  // merges into it and marks the report of that cycle as lost. It keeps the code and agent, so
  // the status bit and the containment are not lost.
  logic [NumAgents-1:0] tag_pend_q, tag_pend_d;
  logic [NumAgents-1:0] tmo_pend_q, tmo_pend_d;
  logic stale_pop_valid;
  logic [AgentW-1:0] stale_pop_agent;
  logic stale_push_ready;
  logic stale_pop;
  logic turn_q;
  ckb_hn_fault_t fault_q, fault_d;

  // Occupancy output unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width(AgentW),
      .Depth(StaleQDepth)
  ) u_stale_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(stale_valid),
      .push_ready_o(stale_push_ready),
      .push_data_i (stale_agent),
      .pop_valid_o (stale_pop_valid),
      .pop_ready_i (stale_pop),
      .pop_data_o  (stale_pop_agent),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    logic fatal_any;
    fatal_any = (tag_pend_q != '0) || (tmo_pend_q != '0);
    stale_pop = stale_pop_valid && (!fatal_any || turn_q);
    tag_pend_d = tag_pend_q;
    tmo_pend_d = tmo_pend_q;
    fault_d = '0;
    if (stale_pop) begin
      fault_d.valid = 1'b1;
      fault_d.code  = HFC_STALE;
      fault_d.index = 8'(stale_pop_agent);
    end else if (tag_pend_q != '0) begin
      for (int a = NumAgents - 1; a >= 0; a--) begin
        if (tag_pend_q[a]) begin
          fault_d.index = 8'(a);
        end
      end
      fault_d.valid = 1'b1;
      fault_d.code = HFC_SNP_TAG;
      tag_pend_d[AgentIdxW'(fault_d.index)] = 1'b0;
    end else if (tmo_pend_q != '0) begin
      for (int a = NumAgents - 1; a >= 0; a--) begin
        if (tmo_pend_q[a]) begin
          fault_d.index = 8'(a);
        end
      end
      fault_d.valid = 1'b1;
      fault_d.code = HFC_SNP_TIMEOUT;
      tmo_pend_d[AgentIdxW'(fault_d.index)] = 1'b0;
    end
    fault_d.lost = ((tag_fault & tag_pend_d) != '0) || ((tmo_fault & tmo_pend_d) != '0);
    tag_pend_d   = tag_pend_d | tag_fault;
    tmo_pend_d   = tmo_pend_d | tmo_fault;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_pend_q <= '0;
      tmo_pend_q <= '0;
      turn_q <= 1'b0;
      fault_q <= '0;
    end else begin
      tag_pend_q <= tag_pend_d;
      tmo_pend_q <= tmo_pend_d;
      turn_q <= !turn_q;
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_stale_room, stale_valid |-> stale_push_ready)
  `CKB_ASSERT(a_lost_with_report, fault_q.lost |-> fault_q.valid)
  `CKB_COVER(c_fault_merged, fault_q.lost)
  `CKB_COVER(c_grant_and_ack_same_agent, grant_valid && ack_valid && (grant_agent == ack_agent))
  // verilator lint_on SYNCASYNCNET

endmodule
