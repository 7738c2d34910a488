// Ordering, ownership, completion and progress properties of the write engine, bound into ckb_wr.
module ckb_wr_props
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter  int unsigned NumPorts    = 1,
    parameter  int unsigned NumTrk      = NumWrTrk,
    parameter  int unsigned CommitBound = 2 * NumTrk + 12,  // cycles
    localparam int unsigned TrkIdxW     = (NumTrk > 1) ? $clog2(NumTrk) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS OF THE ENGINE
    input logic                                 wline_valid_i,
    input logic                                 wline_ready_i,
    input ckb_wline_t                           wline_i,
    input logic                  [NumPorts-1:0] b_valid_i,
    input logic                  [NumPorts-1:0] b_ready_i,
    input logic                  [  AxiIdW-1:0] b_id_i      [NumPorts],
    input ckb_obs_t                             obs_b_i,
    input logic                                 acq_valid_i,
    input logic                                 acq_ready_i,
    input ckb_flit_t                            acq_flit_i,
    input logic                                 rel_valid_i,
    input logic                                 rel_ready_i,
    input ckb_flit_t                            rel_flit_i,
    input logic                                 dato_valid_i,
    input logic                                 dato_ready_i,
    input logic                  [    CrdW-1:0] rel_crd_i,
    input logic                  [    CrdW-1:0] dat_crd_i,
    input logic                                 flush_done_i,

    // INTERNAL EVENTS
    input logic                       link_lost_i,
    input logic                       wack_clear_i,
    input logic                       grant_valid_i,
    input logic                       wack_valid_i,
    input ckb_flit_t                  rsp_flit_i,     // registered response
    input logic                       alloc_valid_i,
    input logic          [TrkIdxW-1:0] alloc_idx_i,
    input ckb_trk_info_t              alloc_info_i,
    input logic                       merge_start_i,
    input logic          [TrkIdxW-1:0] merge_idx_i,
    input logic          [WrSlotW-1:0] merge_slot_i,
    input logic                       done_valid_i,
    input logic          [TrkIdxW-1:0] done_idx_i,
    input logic                       done_end_i,
    input ckb_line_end_t              line_end_i,
    input logic          [ NumTrk-1:0] rdy_write_i,
    input logic          [ NumTrk-1:0] snp_giveup_i,
    input logic          [       3:0] retry_max_i,
    input logic                       flush_i
);

  // One clocked expression per property, so the proof front end takes it as it is. The simulator
  // gets the same check as an implication with the reset as disable clause.
`ifdef FORMAL
`define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) !rst_ni || !(cond) || (prop));
`else
`define CKB_PROP(name, cond, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (prop)) \
    else $error("%m: %s", `"name`");
`endif

  // LANES
  // The simulator checks every domain, burst slot and ID. The proof follows one of each, chosen
  // freely at the start, which covers them all.
`ifdef FORMAL
  localparam int unsigned DomLanes = 1;
  localparam int unsigned SlotLanes = 1;
  localparam int unsigned KeyLanes = 1;
  // the proof harness holds them from the first cycle on
  logic [DomW-1:0] watch_dom;
  logic [WrSlotW-1:0] watch_slot;
  logic [PortW+AxiIdW-1:0] watch_key;

  assign watch_dom  = ckb_wr_formal.watch_dom_i;
  assign watch_slot = ckb_wr_formal.watch_slot_i;
  assign watch_key  = ckb_wr_formal.watch_key_i;
`else
  localparam int unsigned DomLanes = NumDom;
  localparam int unsigned SlotLanes = NumWrSlot;
  localparam int unsigned KeyLanes = NumPorts << AxiIdW;
`endif

  logic [DomW-1:0] lane_dom[DomLanes];
  logic [WrSlotW-1:0] lane_slot[SlotLanes];
  logic [PortW+AxiIdW-1:0] lane_key[KeyLanes];

  for (genvar k = 0; k < DomLanes; k++) begin : g_dom_lane
`ifdef FORMAL
    assign lane_dom[k] = watch_dom;
`else
    assign lane_dom[k] = DomW'(k);
`endif
  end

  for (genvar k = 0; k < SlotLanes; k++) begin : g_slot_lane
`ifdef FORMAL
    assign lane_slot[k] = watch_slot;
`else
    assign lane_slot[k] = WrSlotW'(k);
`endif
  end

  for (genvar k = 0; k < KeyLanes; k++) begin : g_key_lane
`ifdef FORMAL
    assign lane_key[k] = watch_key;
`else
    assign lane_key[k] = (PortW + AxiIdW)'(k);
`endif
  end

  // PIN EVENTS
  logic acq_fire, rel_fire, wr_line_fire, release_fire;
  logic line_end, line_written;
  logic [TrkIdxW-1:0] acq_trk, rel_trk, grant_trk;

  assign acq_fire = acq_valid_i && acq_ready_i;
  assign rel_fire = rel_valid_i && rel_ready_i;
  assign wr_line_fire = rel_fire && (rel_flit_i.op == OP_WR_LINE);
  assign release_fire = rel_fire && (rel_flit_i.op == OP_RELEASE);
  assign acq_trk = TrkIdxW'(acq_flit_i.txn);
  assign rel_trk = TrkIdxW'(rel_flit_i.txn);
  assign grant_trk = TrkIdxW'(rsp_flit_i.txn);
  assign line_end = done_valid_i && done_end_i;
  assign line_written = line_end && line_end_i.written;

  // TRACKER SHADOW
  // Written from allocations and line ends alone: live lines with their domain, tag and line,
  // and get-ownerships and grants seen since the tracker was last decided. A grant with no
  // get-ownership outstanding is a protocol fault and gives no ownership.
  logic [NumTrk-1:0] live_q, ordered_q, acq_out_q, own_q;
  logic [DomW-1:0] dom_q[NumTrk];
  logic [SeqW-1:0] tag_q[NumTrk];
  logic [LineAddrW-1:0] line_q[NumTrk];
  logic [LineAddrW-1:0] req_line_q[NumTrk];
  logic [4:0] requests_q[NumTrk];
  logic [7:0] wait_q[NumTrk];
  logic [NumTrk-1:0] decided;
  logic commit_open;

  // The fabric takes whatever is offered and every credit a commit can need is free
  logic [7:0] wacks_due_q;
  assign commit_open = rel_ready_i && dato_ready_i && (rel_crd_i >= CrdW'(5)) &&
      (dat_crd_i >= CrdW'(10)) && !flush_i && !link_lost_i &&
      (wacks_due_q < 8'(MaxWackOutstanding - 4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wacks_due_q <= '0;
    end else if (wack_clear_i) begin
      wacks_due_q <= '0;
    end else begin
      wacks_due_q <= wacks_due_q + 8'(line_written) - 8'(wack_valid_i && (wacks_due_q != '0));
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_trk
    assign decided[t] = done_valid_i && (done_idx_i == TrkIdxW'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[t] <= 1'b0;
        ordered_q[t] <= 1'b0;
        dom_q[t] <= '0;
        tag_q[t] <= '0;
        line_q[t] <= '0;
        req_line_q[t] <= '0;
        acq_out_q[t] <= 1'b0;
        own_q[t] <= 1'b0;
        requests_q[t] <= '0;
        wait_q[t] <= '0;
      end else begin
        if (alloc_valid_i && (alloc_idx_i == TrkIdxW'(t))) begin
          live_q[t] <= 1'b1;
          ordered_q[t] <= alloc_info_i.ordered;
          dom_q[t] <= alloc_info_i.domain;
          tag_q[t] <= alloc_info_i.tag;
          line_q[t] <= alloc_info_i.laddr;
          requests_q[t] <= '0;
        end else if (decided[t] && done_end_i) begin
          live_q[t] <= 1'b0;
        end else if (acq_fire && (acq_trk == TrkIdxW'(t)) && (requests_q[t] != 5'h1F)) begin
          requests_q[t] <= requests_q[t] + 1'b1;
        end

        // a snoop answered RETURNED ends the ownership without a release
        if (link_lost_i) begin
          acq_out_q[t] <= 1'b0;
          own_q[t] <= 1'b0;
        end else if (acq_fire && (acq_trk == TrkIdxW'(t))) begin
          acq_out_q[t] <= 1'b1;
          req_line_q[t] <= acq_flit_i.addr[AddrW-1:LineOffW];
        end else if (grant_valid_i && (grant_trk == TrkIdxW'(t)) && acq_out_q[t]) begin
          acq_out_q[t] <= 1'b0;
          own_q[t] <= !snp_giveup_i[t];
        end else if (decided[t] || snp_giveup_i[t]) begin
          own_q[t] <= 1'b0;
        end

        if (rdy_write_i[t] && commit_open) begin
          wait_q[t] <= (wait_q[t] == 8'hFF) ? wait_q[t] : wait_q[t] + 1'b1;
        end else begin
          wait_q[t] <= '0;
        end
      end
    end
  end

  // ORDERING
  // An ordered line is written only when no older line of its domain is still live
  logic older_live;

  always_comb begin
    older_live = 1'b0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (live_q[t] && ordered_q[t] && (TrkIdxW'(t) != done_idx_i) &&
          (dom_q[t] == dom_q[done_idx_i]) && tag_older(tag_q[t], tag_q[done_idx_i])) begin
        older_live = 1'b1;
      end
    end
  end

  `CKB_PROP(p_order_older_resolved, line_written && ordered_q[done_idx_i], !older_live)

  // write-lines of an ordered domain leave with consecutive sequence numbers
  for (genvar k = 0; k < DomLanes; k++) begin : g_dom
    logic seen_q;
    logic [SeqW-1:0] last_q;
    logic hit;

    logic relaxed_hit;

    assign hit = wr_line_fire && rel_flit_i.ordered && (rel_flit_i.domain == lane_dom[k]);
    assign relaxed_hit = wr_line_fire && !rel_flit_i.ordered && (rel_flit_i.domain == lane_dom[k]);

    // A relaxed write-line of the domain, after a mode change, starts the count again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q <= 1'b0;
        last_q <= '0;
      end else if (link_lost_i || relaxed_hit) begin
        seen_q <= 1'b0;
      end else if (hit) begin
        seen_q <= 1'b1;
        last_q <= rel_flit_i.seq;
      end
    end

    `CKB_PROP(p_order_seq, hit && seen_q, rel_flit_i.seq == SeqW'(last_q + 1'b1))
  end

  // EXCLUSIVE OWNERSHIP
  logic line_shared, req_shared;

  always_comb begin
    line_shared = 1'b0;
    req_shared  = 1'b0;
    for (int unsigned a = 0; a < NumTrk; a++) begin
      for (int unsigned b = a + 1; b < NumTrk; b++) begin
        if ((acq_out_q[a] || own_q[a]) && (acq_out_q[b] || own_q[b]) &&
            (req_line_q[a] == req_line_q[b])) begin
          line_shared = 1'b1;
        end
      end
      if ((acq_out_q[a] || own_q[a]) && (TrkIdxW'(a) != acq_trk) &&
          (req_line_q[a] == acq_flit_i.addr[AddrW-1:LineOffW])) begin
        req_shared = 1'b1;
      end
    end
  end

  `CKB_PROP(p_own_write, line_written,
            own_q[done_idx_i] && (req_line_q[done_idx_i] == line_q[done_idx_i]))
  `CKB_PROP(p_own_request_once, acq_fire, !acq_out_q[acq_trk] && !own_q[acq_trk] && !req_shared)
  `CKB_PROP(p_own_one_per_line, 1'b1, !line_shared)
  `CKB_PROP(p_own_none_after_flush, flush_done_i, own_q == '0)

  // The queues are emptied with the link, so no message of the lost ownership leaves after it
  logic link_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_lost_q <= 1'b0;
    end else begin
      link_lost_q <= link_lost_i;
    end
  end

  `CKB_PROP(p_own_none_after_link_loss, link_lost_q, !rel_valid_i && !dato_valid_i)

  // NOTHING LOST OR DUPLICATED
  `CKB_PROP(p_alloc_free_tracker, alloc_valid_i, !live_q[alloc_idx_i])
  `CKB_PROP(p_end_live_tracker, line_end, live_q[done_idx_i])

  // A B leaves only for a burst whose last entry was taken, once per burst
  logic wline_fire;
  logic [NumPorts-1:0] b_fire;

  assign wline_fire = wline_valid_i && wline_ready_i;
  assign b_fire = b_valid_i & b_ready_i;

  for (genvar k = 0; k < KeyLanes; k++) begin : g_key
    logic [7:0] closed_q;
    logic closing, answered;

    assign closing = wline_fire && wline_i.last && ({wline_i.port, wline_i.id} == lane_key[k]);

    always_comb begin
      answered = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (b_fire[p] && ({PortW'(p), b_id_i[p]} == lane_key[k])) begin
          answered = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q <= '0;
      end else begin
        closed_q <= closed_q + 8'(closing) - 8'(answered && (closed_q != '0));
      end
    end

    `CKB_PROP(p_b_once_per_burst, answered, closed_q != '0)
  end

  // A B leaves only when no tracker still holds a line of its burst and every write-line sent
  // for the burst is acknowledged. The older burst of a merge is held by the tracker until
  // the merged line ends. A forced end may lose write-acks and answers the bursts it touches
  // at once, so the check stops there until reset, as the watchdog's does.
  logic forced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_q <= 1'b0;
    end else if (wack_clear_i) begin
      forced_q <= 1'b1;
    end
  end

  for (genvar k = 0; k < SlotLanes; k++) begin : g_slot
    logic [NumTrk-1:0] held_q;
    logic [7:0] wl_due_q;
    logic sent, acked;

    assign sent  = wr_line_fire && (WrSlotW'(rel_flit_i.txn) == lane_slot[k]);
    assign acked = wack_valid_i && (WrSlotW'(rsp_flit_i.txn) == lane_slot[k]) && (wl_due_q != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q   <= '0;
        wl_due_q <= '0;
      end else begin
        for (int unsigned t = 0; t < NumTrk; t++) begin
          if (alloc_valid_i && (alloc_idx_i == TrkIdxW'(t))) begin
            held_q[t] <= (alloc_info_i.slot == lane_slot[k]);
          end else if ((decided[t] && done_end_i) || link_lost_i) begin
            held_q[t] <= 1'b0;
          end else if (merge_start_i && (merge_idx_i == TrkIdxW'(t)) &&
                       (merge_slot_i == lane_slot[k])) begin
            held_q[t] <= 1'b1;
          end
        end
        if (wack_clear_i) begin
          wl_due_q <= '0;
        end else begin
          wl_due_q <= wl_due_q + 8'(sent) - 8'(acked);
        end
      end
    end

    `CKB_PROP(p_b_after_lines,
              obs_b_i.valid && (WrSlotW'(obs_b_i.txn) == lane_slot[k]) && !forced_q && !wack_clear_i,
              (held_q == '0) && (wl_due_q == '0))
  end

  // PROGRESS
  // The proof may set a tighter bound than the simulator's, because at four trackers a longer
  // wait is out of reach of the bounded run.
`ifdef CKB_COMMIT_BOUND
  localparam int unsigned WaitLimit = `CKB_COMMIT_BOUND;
`else
  localparam int unsigned WaitLimit = CommitBound;
`endif

  // A line issues at most RETRY_MAX + 1 get-ownerships, with the largest RETRY_MAX since its
  // first one was decided. That decision saw the value of two cycles before the flit is offered.
  logic [3:0] retry_max_p1_q, retry_max_p2_q;
  logic acq_held_q;  // the get-ownership on offer is still the one of the cycle before
  logic acq_new;
  logic [3:0] retry_max_then;

  assign acq_new = acq_valid_i && !acq_held_q;
  assign retry_max_then = (retry_max_p1_q > retry_max_p2_q) ? retry_max_p1_q : retry_max_p2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_max_p1_q <= '0;
      retry_max_p2_q <= '0;
      acq_held_q <= 1'b0;
    end else begin
      retry_max_p1_q <= retry_max_i;
      retry_max_p2_q <= retry_max_p1_q;
      acq_held_q <= acq_valid_i && !acq_ready_i && !link_lost_i;
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_progress
    logic asked_q;
    logic [3:0] retry_top_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        asked_q <= 1'b0;
        retry_top_q <= '0;
      end else if (alloc_valid_i && (alloc_idx_i == TrkIdxW'(t))) begin
        asked_q <= 1'b0;
      end else if (acq_new && (acq_trk == TrkIdxW'(t)) && !asked_q) begin
        asked_q <= 1'b1;
        retry_top_q <= (retry_max_i > retry_max_then) ? retry_max_i : retry_max_then;
      end else if (retry_max_i > retry_top_q) begin
        retry_top_q <= retry_max_i;
      end
    end

    `CKB_PROP(p_commit_bound, 1'b1, wait_q[t] < 8'(WaitLimit))
    `CKB_PROP(p_retry_bound, live_q[t], requests_q[t] <= ({1'b0, retry_top_q} + 5'd1))
  end

`undef CKB_PROP

endmodule

bind ckb_wr ckb_wr_props #(
    .NumPorts(NumPorts),
    .NumTrk  (NumTrk)
) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wline_valid_i (wline_valid_i),
    .wline_ready_i (wline_ready_o),
    .wline_i       (wline_i),
    .b_valid_i     (b_valid_o),
    .b_ready_i     (b_ready_i),
    .b_id_i        (b_id_o),
    .obs_b_i       (obs_b_o),
    .acq_valid_i   (acq_valid_o),
    .acq_ready_i   (acq_ready_i),
    .acq_flit_i    (acq_flit_o),
    .rel_valid_i   (rel_valid_o),
    .rel_ready_i   (rel_ready_i),
    .rel_flit_i    (rel_flit_o),
    .dato_valid_i  (dato_valid_o),
    .dato_ready_i  (dato_ready_i),
    .rel_crd_i     (rel_crd_i),
    .dat_crd_i     (dat_crd_i),
    .flush_done_i  (flush_done_o),
    .link_lost_i   (link_lost),
    .wack_clear_i  (wack_clear),
    .grant_valid_i (grant_valid),
    .wack_valid_i  (wack_valid),
    .rsp_flit_i    (rsp_flit_q),
    .alloc_valid_i (alloc_valid),
    .alloc_idx_i   (alloc_idx),
    .alloc_info_i  (alloc_info),
    .merge_start_i (merge_start),
    .merge_idx_i   (merge_idx),
    .merge_slot_i  (merge_slot),
    .done_valid_i  (done_valid),
    .done_idx_i    (done_idx),
    .done_end_i    (done_end),
    .line_end_i    (line_end),
    .rdy_write_i   (rdy_write),
    .snp_giveup_i  (snp_giveup),
    .retry_max_i   (retry_max_q),
    .flush_i       (flush_q)
);
