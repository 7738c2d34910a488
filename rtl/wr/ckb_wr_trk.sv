// Write tracker table: per-line state, get-ownership issue and grant timeouts.
module ckb_wr_trk
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter  int unsigned NumTrk  = NumWrTrk,
    localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input logic                        alloc_valid_i,
    input logic          [TrkIdxW-1:0] alloc_idx_i,
    input ckb_trk_info_t               alloc_info_i,
    input logic                        alloc_wait_i,
    input logic          [TrkIdxW-1:0] alloc_wait_idx_i,

    // MERGE
    input logic               merge_start_i,
    input logic [TrkIdxW-1:0] merge_idx_i,
    input logic [WrSlotW-1:0] merge_slot_i,
    input logic               merge_done_i,

    // CHAIN AND DOMAINS
    input logic [NumTrk-1:0] head_i,
    input logic [NumDom-1:0] dom_failed_i,
    input logic [  SeqW-1:0] dom_fail_tag_i[NumDom],

    // GRANT
    input  logic               grant_valid_i,
    input  logic [TrkIdxW-1:0] grant_idx_i,
    input  logic               grant_err_i,
    output logic               grant_unexpected_o,

    // SNOOP DECISION
    input  logic [NumTrk-1:0] snp_hit_i,
    output logic [NumTrk-1:0] snp_giveup_o,

    // COMMIT
    input  logic               pick_valid_i,
    input  logic [TrkIdxW-1:0] pick_idx_i,
    input  logic               done_valid_i,
    input  logic [TrkIdxW-1:0] done_idx_i,
    input  logic               done_end_i,    // the tracker ends, else it requests again
    output logic [ NumTrk-1:0] rdy_write_o,
    output logic [ NumTrk-1:0] rdy_rel_o,
    output logic [ NumTrk-1:0] rdy_retry_o,
    output logic [ NumTrk-1:0] rdy_silent_o,
    output logic [ NumTrk-1:0] urgent_o,

    // TABLE VIEWS
    output ckb_trk_info_t              info_o     [NumTrk],
    output logic          [NumTrk-1:0] busy_o,
    output logic          [NumTrk-1:0] line_tail_o,
    output logic          [NumTrk-1:0] mergeable_o,
    output logic          [NumTrk-1:0] freed_o,              // ends this cycle
    output logic                       quiet_o,              // nothing busy but parked trackers

    // GET-OWNERSHIP OUT
    output logic                      acq_valid_o,
    input  logic                      acq_ready_i,
    output ckb_flit_t                 acq_flit_o,
    output logic      [AddrBytes-1:0] acq_apar_o,

    // CONTROL
    input logic [3:0] retry_max_i,
    input logic       flush_i,
    input logic       flush_force_i,
    input logic       link_lost_i,
    input logic       link_gone_i,  // the link was lost and is not up again

    // TIMEOUTS
    input  logic               tick_i,
    input  logic [        7:0] timeout_limit_i,
    output logic               to_valid_o,
    output logic [TrkIdxW-1:0] to_idx_o,
    input  logic               to_ack_i
);

  // TRACKER STATE
  ckb_trk_e state_q[NumTrk];
  ckb_trk_e state_d[NumTrk];
  ckb_trk_info_t info_q[NumTrk];
  logic [NumTrk-1:0] fail_q, fail_d;
  logic [NumTrk-1:0] snoop_seen_q, snoop_seen_d;
  logic [NumTrk-1:0] must_end_q, must_end_d;
  logic [NumTrk-1:0] give_up_q, give_up_d;
  logic [NumTrk-1:0] merging_q;
  logic [NumTrk-1:0] line_tail_q;
  logic [NumTrk-1:0] dead_q;  // ends without a message
  logic [NumTrk-1:0] dom_fail_q;  // its domain failed at or before this line
  logic [NumTrk-1:0] retry_ok_q;  // give-ups left before the final get-ownership
  logic [NumTrk-1:0] to_pend_q, to_pend_d;
  logic [NumTrk-1:0] to_done_q, to_done_d;
  logic [3:0] retry_q[NumTrk];
  logic [3:0] retry_d[NumTrk];
  logic [7:0] age_q[NumTrk];
  logic [7:0] age_d[NumTrk];
  logic [TrkIdxW-1:0] wait_idx_q[NumTrk];

  logic [NumTrk-1:0] fail_any;
  logic [NumTrk-1:0] req_vec;
  logic [NumTrk-1:0] acq_onehot;
  logic [TrkIdxW-1:0] acq_idx;
  logic acq_pick_valid;
  logic acq_take;
  logic [NumTrk-1:0] unexpected;
  logic [NumTrk-1:0] holding;  // requests or holds ownership

  for (genvar t = 0; t < NumTrk; t++) begin : g_view
    assign fail_any[t] = fail_q[t] || flush_i || dom_fail_q[t] || link_gone_i;
    assign busy_o[t] = (state_q[t] != TRK_IDLE);
    assign info_o[t] = info_q[t];
    assign freed_o[t] = done_valid_i && done_end_i && (done_idx_i == TrkIdxW'(t));
    assign holding[t] = (state_q[t] != TRK_IDLE) && (state_q[t] != TRK_WAIT) &&
        (state_q[t] != TRK_DEAD) && !dead_q[t];
    assign req_vec[t] = (state_q[t] == TRK_REQ) && !fail_any[t] && (retry_ok_q[t] || head_i[t]);
    assign rdy_write_o[t] = (state_q[t] == TRK_OWN) && !fail_any[t] && !give_up_q[t] &&
        !merging_q[t] && head_i[t];
    assign rdy_rel_o[t] = (state_q[t] == TRK_OWN) && fail_any[t] && !merging_q[t];
    assign rdy_retry_o[t] = (state_q[t] == TRK_OWN) && give_up_q[t] && !fail_any[t] &&
        !merging_q[t];
    assign rdy_silent_o[t] = (state_q[t] == TRK_DEAD) && !merging_q[t];
    assign urgent_o[t] = must_end_q[t] && (rdy_write_o[t] || rdy_rel_o[t] || rdy_retry_o[t]);
    assign mergeable_o[t] = ((state_q[t] == TRK_WAIT) || (state_q[t] == TRK_REQ) ||
        (state_q[t] == TRK_ACQ) || (state_q[t] == TRK_OWN)) && !fail_any[t] && !merging_q[t] &&
        !must_end_q[t] && !snoop_seen_q[t] &&
        retry_ok_q[t];
  end

  assign line_tail_o = line_tail_q;

  logic [NumTrk-1:0] parked;
  for (genvar t = 0; t < NumTrk; t++) begin : g_parked
    assign parked[t] = (state_q[t] == TRK_PARK);
  end

  // GET-OWNERSHIP ISSUE
  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b1)
  ) u_acq_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_vec),
      .advance_i(acq_take),
      .onehot_o (acq_onehot),
      .idx_o    (acq_idx),
      .valid_o  (acq_pick_valid)
  );

  logic acq_valid_q;
  ckb_flit_t acq_flit_q;
  logic [AddrBytes-1:0] acq_apar_q;

  assign acq_take = acq_pick_valid && (!acq_valid_q || acq_ready_i) && !link_lost_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_valid_q <= 1'b0;
      acq_flit_q  <= '0;
      acq_apar_q  <= '0;
    end else if (link_lost_i || link_gone_i) begin
      acq_valid_q <= 1'b0;
    end else if (acq_take) begin
      acq_valid_q <= 1'b1;
      acq_flit_q <= '0;
      acq_flit_q.op <= OP_GET_OWN;
      acq_flit_q.txn <= TxnW'(acq_idx);
      acq_flit_q.addr <= {info_q[acq_idx].laddr, {LineOffW{1'b0}}};
      acq_apar_q <= info_q[acq_idx].apar;
    end else if (acq_ready_i) begin
      acq_valid_q <= 1'b0;
    end
  end

  assign acq_valid_o = acq_valid_q;
  assign acq_flit_o  = acq_flit_q;
  assign acq_apar_o  = acq_apar_q;

  // NEXT STATE
  // Every event of the cycle lands in one next state: allocation, wait release, issue, grant,
  // snoop decision, commit pick, completion, merge, flush and link loss.
  for (genvar t = 0; t < NumTrk; t++) begin : g_next
    logic alloc_hit, grant_hit, pick_hit, done_hit, wait_over;
    logic granted_now, own_after, endable_after, hit_now;

    assign alloc_hit = alloc_valid_i && (alloc_idx_i == TrkIdxW'(t));
    assign grant_hit = grant_valid_i && (grant_idx_i == TrkIdxW'(t));
    assign pick_hit = pick_valid_i && (pick_idx_i == TrkIdxW'(t));
    assign done_hit = done_valid_i && (done_idx_i == TrkIdxW'(t));
    assign wait_over = freed_o[wait_idx_q[t]];

    // Snoop outcome on the state after this cycle's grant
    assign granted_now = grant_hit && ((state_q[t] == TRK_ACQ) || (state_q[t] == TRK_PARK));
    // a grant with error status gives no ownership
    assign own_after = (state_q[t] == TRK_OWN) || (granted_now && !grant_err_i);
    assign endable_after = head_i[t] || fail_any[t] || give_up_q[t] ||
        (granted_now && (snoop_seen_q[t] || (state_q[t] == TRK_PARK)));
    assign hit_now = snp_hit_i[t] && !link_lost_i;
    // An owned head answers PENDING even while a merge is under way, so a stream of merges
    // and snoops can never give up the head again and again.
    assign snp_giveup_o[t] = hit_now && own_after && !endable_after;

    assign unexpected[t] = grant_hit && !granted_now;

    always_comb begin
      state_d[t] = state_q[t];
      fail_d[t] = fail_q[t];
      snoop_seen_d[t] = snoop_seen_q[t];
      must_end_d[t] = must_end_q[t];
      give_up_d[t] = give_up_q[t];
      retry_d[t] = retry_q[t];

      unique case (state_q[t])
        TRK_IDLE: begin
          if (alloc_hit) begin
            state_d[t] = alloc_wait_i ? TRK_WAIT : TRK_REQ;
            fail_d[t] = 1'b0;
            snoop_seen_d[t] = 1'b0;
            must_end_d[t] = 1'b0;
            give_up_d[t] = 1'b0;
            retry_d[t] = '0;
          end
        end
        TRK_WAIT: begin
          // A flush drops the line at once, because the tracker it waits for may stay parked
          // until after the flush.
          if (flush_i) begin
            state_d[t] = TRK_DEAD;
          end else if (wait_over) begin
            state_d[t] = fail_any[t] ? TRK_DEAD : TRK_REQ;
          end
        end
        TRK_REQ: begin
          if (fail_any[t]) begin
            state_d[t] = TRK_DEAD;
          end else if (acq_take && acq_onehot[t]) begin
            state_d[t] = TRK_ACQ;
            snoop_seen_d[t] = 1'b0;
          end
        end
        TRK_ACQ: begin
          if (grant_hit && grant_err_i) begin
            state_d[t] = TRK_DEAD;
            fail_d[t]  = 1'b1;
          end else if (grant_hit) begin
            state_d[t] = TRK_OWN;
            if (fail_any[t]) begin
              fail_d[t] = 1'b1;
            end else if (snoop_seen_q[t]) begin
              // the line was asked for before the grant came, so it must go at once
              if (head_i[t]) begin
                must_end_d[t] = 1'b1;
              end else begin
                give_up_d[t] = 1'b1;
                retry_d[t]   = (retry_q[t] == 4'hF) ? retry_q[t] : retry_q[t] + 1'b1;
              end
            end
          end else if (flush_force_i) begin
            state_d[t] = TRK_PARK;
          end else if (hit_now) begin
            snoop_seen_d[t] = 1'b1;
          end
          if (flush_i) begin
            fail_d[t] = 1'b1;
          end
        end
        TRK_OWN: begin
          if (pick_hit) begin
            state_d[t] = TRK_PIPE;
          end
          if (fail_any[t]) begin
            fail_d[t] = 1'b1;
          end
        end
        TRK_PIPE: begin
          if (done_hit) begin
            state_d[t] = done_end_i ? TRK_IDLE : TRK_REQ;
            give_up_d[t] = 1'b0;
            must_end_d[t] = 1'b0;
            snoop_seen_d[t] = 1'b0;
          end
        end
        TRK_PARK: begin
          if (grant_hit) begin
            state_d[t] = grant_err_i ? TRK_DEAD : TRK_OWN;
            fail_d[t]  = 1'b1;
          end
        end
        TRK_DEAD: begin
          if (pick_hit) begin
            state_d[t] = TRK_PIPE;
          end
        end
        default: state_d[t] = TRK_IDLE;
      endcase

      // snoop decision, after the grant above
      if (hit_now && own_after) begin
        if (snp_giveup_o[t]) begin
          state_d[t] = TRK_REQ;
          give_up_d[t] = 1'b0;
          must_end_d[t] = 1'b0;
          snoop_seen_d[t] = 1'b0;
          retry_d[t] = (retry_q[t] == 4'hF) ? retry_q[t] : retry_q[t] + 1'b1;
          if (granted_now && fail_any[t]) begin
            fail_d[t] = 1'b1;
          end
        end else begin
          must_end_d[t] = 1'b1;
        end
      end

      // link loss ends everything without messages; the commit pipeline drops its own
      if (link_lost_i && (state_q[t] != TRK_IDLE) && (state_q[t] != TRK_PIPE)) begin
        state_d[t] = TRK_DEAD;
        fail_d[t]  = 1'b1;
      end
    end

    // GRANT AGE
    always_comb begin
      age_d[t] = age_q[t];
      to_pend_d[t] = to_pend_q[t];
      to_done_d[t] = to_done_q[t];
      if (state_q[t] != TRK_ACQ) begin
        age_d[t] = '0;
        to_done_d[t] = 1'b0;
      end else if (tick_i && (age_q[t] != 8'hFF)) begin
        age_d[t] = age_q[t] + 1'b1;
      end
      if ((state_q[t] == TRK_ACQ) && !to_done_q[t] && (timeout_limit_i != '0) &&
          (age_q[t] >= timeout_limit_i)) begin
        to_pend_d[t] = 1'b1;
        to_done_d[t] = 1'b1;
      end
      if (to_ack_i && (to_idx_o == TrkIdxW'(t))) begin
        to_pend_d[t] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[t] <= TRK_IDLE;
        info_q[t] <= '0;
        fail_q[t] <= 1'b0;
        snoop_seen_q[t] <= 1'b0;
        must_end_q[t] <= 1'b0;
        give_up_q[t] <= 1'b0;
        merging_q[t] <= 1'b0;
        line_tail_q[t] <= 1'b0;
        dead_q[t] <= 1'b0;
        dom_fail_q[t] <= 1'b0;
        retry_ok_q[t] <= 1'b0;
        retry_q[t] <= '0;
        age_q[t] <= '0;
        to_pend_q[t] <= 1'b0;
        to_done_q[t] <= 1'b0;
        wait_idx_q[t] <= '0;
      end else begin
        state_q[t] <= state_d[t];
        // registered to keep the domain lookup out of the commit pick; the commit stage
        // checks the domain again
        dom_fail_q[t] <= !alloc_hit && info_q[t].ordered && dom_failed_i[info_q[t].domain] &&
            !tag_older(
            info_q[t].tag, dom_fail_tag_i[info_q[t].domain]
        );
        if (state_d[t] == TRK_DEAD) begin
          dead_q[t] <= 1'b1;
        end else if (state_d[t] == TRK_IDLE) begin
          dead_q[t] <= 1'b0;
        end
        fail_q[t] <= fail_d[t];
        snoop_seen_q[t] <= snoop_seen_d[t];
        must_end_q[t] <= must_end_d[t];
        give_up_q[t] <= give_up_d[t];
        retry_q[t] <= retry_d[t];
        retry_ok_q[t] <= (retry_d[t] < retry_max_i);
        age_q[t] <= age_d[t];
        to_pend_q[t] <= to_pend_d[t];
        to_done_q[t] <= to_done_d[t];
        if (alloc_hit) begin
          info_q[t] <= alloc_info_i;
          wait_idx_q[t] <= alloc_wait_idx_i;
          line_tail_q[t] <= 1'b1;
        end else if (alloc_valid_i && alloc_wait_i && (alloc_wait_idx_i == TrkIdxW'(t))) begin
          line_tail_q[t] <= 1'b0;
        end
        if (merge_start_i && (merge_idx_i == TrkIdxW'(t))) begin
          merging_q[t]   <= !merge_done_i;
          info_q[t].slot <= merge_slot_i;
        end else if (merge_done_i && (merge_idx_i == TrkIdxW'(t))) begin
          merging_q[t] <= 1'b0;
        end
      end
    end
  end

  assign grant_unexpected_o = |unexpected;

  // TIMEOUT REPORT
  // verilator lint_off UNUSEDSIGNAL
  logic [NumTrk-1:0] to_onehot;  // the index is used
  // verilator lint_on UNUSEDSIGNAL
  logic to_any;

  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b0)
  ) u_to_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (to_pend_q),
      .advance_i(to_ack_i),
      .onehot_o (to_onehot),
      .idx_o    (to_idx_o),
      .valid_o  (to_any)
  );

  assign to_valid_o = to_any;

  // QUIET
  always_comb begin
    quiet_o = !acq_valid_q;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if ((state_q[t] != TRK_IDLE) && (state_q[t] != TRK_PARK)) begin
        quiet_o = 1'b0;
      end
    end
  end

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  // a lost link drops the flit on offer
  `CKB_ASSERT(a_acq_hold, (acq_valid_o && !acq_ready_i && !link_lost_i) |=> acq_valid_o)
  `CKB_ASSERT(a_acq_stable, (acq_valid_o && !acq_ready_i && !link_lost_i) |=> $stable
                            ({acq_flit_o, acq_apar_o}))
  `CKB_ASSERT(a_alloc_idle, alloc_valid_i |-> (state_q[alloc_idx_i] == TRK_IDLE))
  `CKB_ASSERT(
      a_pick_ready,
      pick_valid_i |-> (rdy_write_o[pick_idx_i] || rdy_rel_o[pick_idx_i] || rdy_retry_o[pick_idx_i] || rdy_silent_o[pick_idx_i]))
  `CKB_ASSERT(a_done_pipe, done_valid_i |-> (state_q[done_idx_i] == TRK_PIPE))
  `CKB_ASSERT(a_pick_not_given_up, pick_valid_i |-> !snp_giveup_o[pick_idx_i])
  `CKB_ASSERT(a_snoop_hit_onehot, $onehot0(snp_hit_i & holding))
  `CKB_ASSERT(a_merge_target, merge_start_i |-> mergeable_o[merge_idx_i])
  // no ownership after the release, the write-line or a flush
  `CKB_ASSERT(a_end_frees, (done_valid_i && done_end_i) |=> (state_q[$past(done_idx_i)
                           ] == TRK_IDLE))
  `CKB_ASSERT(a_quiet_no_owner, quiet_o |-> ((holding & ~parked) == '0))
  // A flush drops waiting trackers without handing their line's tail back, so it must end only
  // with every tracker idle, as it does when resume is taken in the safe state.
  `CKB_ASSERT(a_flush_ends_idle, ($past(flush_i) && !flush_i) |-> (busy_o == '0))
  // tracker indexes stay below the table's depth wherever the value read is used
  `CKB_ASSERT(a_acq_idx_range, acq_take |-> (acq_idx < TrkIdxW'(NumTrk)))
  for (genvar t = 0; t < NumTrk; t++) begin : g_wait_sva
    `CKB_ASSERT(a_wait_idx_range, (state_q[t] == TRK_WAIT) |-> (wait_idx_q[t] < TrkIdxW'(NumTrk)))
  end

`ifndef SYNTHESIS
  // at most one tracker per line requests or holds ownership
  logic line_clash;
  always_comb begin
    line_clash = 1'b0;
    for (int unsigned a = 0; a < NumTrk; a++) begin
      for (int unsigned b = a + 1; b < NumTrk; b++) begin
        if (holding[a] && holding[b] && (info_q[a].laddr == info_q[b].laddr)) begin
          line_clash = 1'b1;
        end
      end
    end
  end
  `CKB_ASSERT(a_one_owner_per_line, !line_clash)

  // Every write completes after at most RETRY_MAX + 1 grants, with the largest RETRY_MAX since
  // its first get-ownership was issued. That issue saw the value of the cycle before.
  logic [3:0] retry_max_past_q;
  logic [4:0] grants_q[NumTrk];
  logic [3:0] retry_top_q[NumTrk];
  logic [NumTrk-1:0] asked_q;
  logic [NumTrk-1:0] grant_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_max_past_q <= '0;
    end else begin
      retry_max_past_q <= retry_max_i;
    end
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_grant_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grants_q[t] <= '0;
        retry_top_q[t] <= '0;
        asked_q[t] <= 1'b0;
      end else if (alloc_valid_i && (alloc_idx_i == TrkIdxW'(t))) begin
        grants_q[t] <= '0;
        asked_q[t]  <= 1'b0;
      end else begin
        if (grant_valid_i && (grant_idx_i == TrkIdxW'(t)) && (state_q[t] == TRK_ACQ)) begin
          grants_q[t] <= grants_q[t] + 1'b1;
        end
        if (acq_take && acq_onehot[t] && !asked_q[t]) begin
          asked_q[t] <= 1'b1;
          retry_top_q[t] <= (retry_max_i > retry_max_past_q) ? retry_max_i : retry_max_past_q;
        end else if (retry_max_i > retry_top_q[t]) begin
          retry_top_q[t] <= retry_max_i;
        end
      end
    end
    assign grant_over[t] = (grants_q[t] > ({1'b0, retry_top_q[t]} + 5'd1));
  end
  `CKB_ASSERT(a_retry_bound, grant_over == '0)
`endif

  // verilator lint_on SYNCASYNCNET

endmodule
