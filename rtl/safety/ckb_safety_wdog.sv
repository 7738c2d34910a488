// Ordering watchdog on write-lines, write-acks and B responses seen at the unit boundaries.
module ckb_safety_wdog
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ckb_obs_t obs_wrline_i,
    input ckb_obs_t obs_wack_i,
    input ckb_obs_t obs_b_i,
    input ckb_merge_obs_t obs_merge_i,

    input  logic       inj_en_i,   // flip one sequence bit of the next checked write-line
    input  logic [2:0] inj_bit_i,
    output logic       inj_fire_o,

    output ckb_fault_t fault_o,
    output logic       fault_ack_o  // from the write-ack or B check, which lost messages can trip
);

  localparam int unsigned SlotCntW = 7;

  // DOMAIN AND SLOT STATE
  logic [NumDom-1:0] started_q, started_d;  // an ordered write-line was seen
  logic [NumDom-1:0][SeqW-1:0] commit_q, commit_d;  // last committed sequence number
  logic [NumDom-1:0][SeqW-1:0] ack_q, ack_d;  // last acknowledged sequence number
  logic [NumWrSlot-1:0][SlotCntW-1:0] slot_cnt_q, slot_cnt_d;  // write-lines awaiting their ack

  // MERGED SLOT STATE
  // A slot whose line was merged into a newer burst's tracker waits first for that tracker's
  // write-line, which carries the newer slot, and then for the acks of the newer slot up to it.
  ckb_merge_obs_t merge_q;
  logic [NumWrSlot-1:0] link_wait_q, link_wait_d;  // write-line of the link not yet sent
  logic [NumWrSlot-1:0][TrkW-1:0] link_trk_q, link_trk_d;
  logic [NumWrSlot-1:0][WrSlotW-1:0] link_slot_q, link_slot_d;
  logic [NumWrSlot-1:0][SlotCntW-1:0] link_cnt_q, link_cnt_d;  // acks of the newer slot still due
  logic [SlotCntW-1:0] wl_cnt_next;
  logic [SlotCntW-1:0] b_link_cnt;
  logic                merge_ok;

  logic [    DomW-1:0] wl_dom;
  logic [    DomW-1:0] wa_dom;
  logic [ WrSlotW-1:0] wl_slot;
  logic [ WrSlotW-1:0] wa_slot;
  logic [ WrSlotW-1:0] b_slot;
  logic                wl_slot_ok;
  logic                wa_slot_ok;
  logic                b_slot_ok;
  logic                wl_checked;
  logic [    SeqW-1:0] wl_seq_seen;
  logic                wl_err;
  logic                wa_checked;
  logic                wa_err;
  logic                b_err;
  logic [SlotCntW-1:0] b_cnt;
  ckb_fault_t fault_q, fault_d;
  logic fault_ack_q;

  assign wl_dom = obs_wrline_i.domain;
  assign wa_dom = obs_wack_i.domain;
  assign wl_slot = obs_wrline_i.txn[WrSlotW-1:0];
  assign wa_slot = obs_wack_i.txn[WrSlotW-1:0];
  assign b_slot = obs_b_i.txn[WrSlotW-1:0];
  assign wl_slot_ok = obs_wrline_i.valid && (obs_wrline_i.txn < TxnW'(NumWrSlot));
  assign wa_slot_ok = obs_wack_i.valid && (obs_wack_i.txn < TxnW'(NumWrSlot));
  assign b_slot_ok = obs_b_i.valid && (obs_b_i.txn < TxnW'(NumWrSlot));

  // Status bits and the ordering of a B are not inputs to these checks.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_obs;
  assign unused_obs = ^{obs_wrline_i.err, obs_wack_i.ordered, obs_wack_i.err, obs_b_i.ordered,
                        obs_b_i.domain, obs_b_i.seq, obs_b_i.err};
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE-LINE ORDER
  // The first ordered write-line of a domain sets its start, so sequence numbers may begin anywhere.
  assign wl_checked = obs_wrline_i.valid && obs_wrline_i.ordered && started_q[wl_dom];
  assign inj_fire_o = wl_checked && inj_en_i;
  assign wl_seq_seen = obs_wrline_i.seq ^ (inj_fire_o ? SeqW'(1) << inj_bit_i : '0);
  assign wl_err = wl_checked && (wl_seq_seen != commit_q[wl_dom] + 1'b1);

  // WRITE-ACK ORDER
  // Acks of a domain whose last write-line was unordered are not checked for order.
  assign wa_checked = obs_wack_i.valid && started_q[wa_dom];
  assign wa_err = wa_checked && ((obs_wack_i.seq != ack_q[wa_dom] + 1'b1) ||
                                 (ack_q[wa_dom] == commit_q[wa_dom]));

  // B AFTER EVERY ACK
  // The slot count and link count of the B's slot, each less an ack that arrives in the same cycle
  always_comb begin
    b_cnt = '0;
    b_link_cnt = '0;
    for (int unsigned slot = 0; slot < NumWrSlot; slot++) begin
      if (b_slot == WrSlotW'(slot)) begin
        b_cnt = slot_cnt_q[slot];
        b_link_cnt = link_cnt_q[slot];
        if (wa_slot_ok && (wa_slot == link_slot_q[slot]) && (link_cnt_q[slot] != '0)) begin
          b_link_cnt = link_cnt_q[slot] - 1'b1;
        end
      end
    end
    if (wa_slot_ok && (wa_slot == b_slot) && (b_cnt != '0)) begin
      b_cnt = b_cnt - 1'b1;
    end
  end

  assign b_err = b_slot_ok && ((b_cnt != '0) || (b_link_cnt != '0));

  // STATE UPDATE
  always_comb begin
    started_d  = started_q;
    commit_d   = commit_q;
    ack_d      = ack_q;
    slot_cnt_d = slot_cnt_q;

    if (wa_checked) begin
      ack_d[wa_dom] = obs_wack_i.seq;
    end

    if (obs_wrline_i.valid) begin
      if (!obs_wrline_i.ordered) begin
        started_d[wl_dom] = 1'b0;
      end else begin
        started_d[wl_dom] = 1'b1;
        commit_d[wl_dom]  = obs_wrline_i.seq;
        if (!started_q[wl_dom]) begin
          ack_d[wl_dom] = obs_wrline_i.seq - 1'b1;
        end
      end
    end

    // A B clears its slot, so a forced end that skipped an ack leaves nothing behind.
    for (int unsigned slot = 0; slot < NumWrSlot; slot++) begin
      if (b_slot_ok && (b_slot == WrSlotW'(slot))) begin
        slot_cnt_d[slot] = '0;
      end else if (wl_slot_ok && (wl_slot == WrSlotW'(slot))) begin
        if (!(wa_slot_ok && (wa_slot == WrSlotW'(slot)) && (slot_cnt_q[slot] != '0))) begin
          slot_cnt_d[slot] = slot_cnt_q[slot] + 1'b1;
        end
      end else if (wa_slot_ok && (wa_slot == WrSlotW'(slot)) && (slot_cnt_q[slot] != '0)) begin
        slot_cnt_d[slot] = slot_cnt_q[slot] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= '0;
      commit_q   <= '0;
      ack_q      <= '0;
      slot_cnt_q <= '0;
    end else begin
      started_q  <= started_d;
      commit_q   <= commit_d;
      ack_q      <= ack_d;
      slot_cnt_q <= slot_cnt_d;
    end
  end

  // MERGE LINKS
  // Taken through a flop, because the event comes from the intake logic of the write engine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '0;
    end else begin
      merge_q <= obs_merge_i;
    end
  end

  assign merge_ok = merge_q.valid && (merge_q.old_slot < WrSlotW'(NumWrSlot)) &&
      (merge_q.new_slot < WrSlotW'(NumWrSlot));

  // Write-lines of one slot are acknowledged in order, so the link waits for every ack of the newer
  // slot that is due once its write-line has left. The count is picked from the register and then
  // updated as for the slot itself, to keep the ack compare out of the pick.
  logic [SlotCntW-1:0] wl_cnt_now;

  always_comb begin
    wl_cnt_now = '0;
    for (int unsigned slot = 0; slot < NumWrSlot; slot++) begin
      if (wl_slot == WrSlotW'(slot)) begin
        wl_cnt_now = slot_cnt_q[slot];
      end
    end
  end

  always_comb begin
    if (b_slot_ok && (b_slot == wl_slot)) begin
      wl_cnt_next = '0;
    end else if (wa_slot_ok && (wa_slot == wl_slot) && (wl_cnt_now != '0)) begin
      wl_cnt_next = wl_cnt_now;
    end else begin
      wl_cnt_next = wl_cnt_now + 1'b1;
    end
  end

  // The merge is seen a cycle late, so a write-line or B of the newer slot in that cycle is taken
  // as coming after it.
  always_comb begin
    link_wait_d = link_wait_q;
    link_trk_d  = link_trk_q;
    link_slot_d = link_slot_q;
    link_cnt_d  = link_cnt_q;

    for (int unsigned slot = 0; slot < NumWrSlot; slot++) begin
      if (b_slot_ok && (b_slot == WrSlotW'(slot))) begin
        link_wait_d[slot] = 1'b0;
        link_cnt_d[slot]  = '0;
      end else begin
        if (merge_ok && (merge_q.old_slot == WrSlotW'(slot))) begin
          link_wait_d[slot] = 1'b1;
          link_trk_d[slot]  = merge_q.trk;
          link_slot_d[slot] = merge_q.new_slot;
          link_cnt_d[slot]  = '0;
        end else if (link_wait_q[slot] && merge_ok && (merge_q.trk == link_trk_q[slot]) &&
                     (merge_q.old_slot == link_slot_q[slot])) begin
          // A further merge into the same tracker passes the wait on to the newest slot
          link_slot_d[slot] = merge_q.new_slot;
        end

        if (link_wait_d[slot]) begin
          if (wl_slot_ok && (wl_slot == link_slot_d[slot])) begin
            link_wait_d[slot] = 1'b0;
            link_cnt_d[slot]  = wl_cnt_next;
          end else if (b_slot_ok && (b_slot == link_slot_d[slot])) begin
            link_wait_d[slot] = 1'b0;
          end
        end else if (link_cnt_q[slot] != '0) begin
          if (b_slot_ok && (b_slot == link_slot_q[slot])) begin
            link_cnt_d[slot] = '0;
          end else if (wa_slot_ok && (wa_slot == link_slot_q[slot])) begin
            link_cnt_d[slot] = link_cnt_q[slot] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_wait_q <= '0;
      link_trk_q  <= '0;
      link_slot_q <= '0;
      link_cnt_q  <= '0;
    end else begin
      link_wait_q <= link_wait_d;
      link_trk_q  <= link_trk_d;
      link_slot_q <= link_slot_d;
      link_cnt_q  <= link_cnt_d;
    end
  end

  // FAULT
  always_comb begin
    fault_d = '0;
    fault_d.code = FC_WDOG;
    if (wl_err) begin
      fault_d.valid = 1'b1;
      fault_d.index = 8'(wl_dom);
    end else if (wa_err) begin
      fault_d.valid = 1'b1;
      fault_d.index = 8'(wa_dom);
    end else if (b_err) begin
      fault_d.valid = 1'b1;
      fault_d.index = 8'(b_slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q     <= '0;
      fault_ack_q <= 1'b0;
    end else begin
      fault_q     <= fault_d;
      fault_ack_q <= !wl_err && (wa_err || b_err);
    end
  end

  assign fault_o     = fault_q;
  assign fault_ack_o = fault_ack_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_slot_in_range, obs_wrline_i.valid |-> wl_slot_ok)
  `CKB_ASSERT(a_ack_slot_in_range, obs_wack_i.valid |-> wa_slot_ok)
  `CKB_ASSERT(a_b_slot_in_range, obs_b_i.valid |-> b_slot_ok)
  `CKB_ASSERT(a_slot_no_wrap, !(wl_slot_ok && (slot_cnt_q[wl_slot] == '1)))
  `CKB_ASSERT(a_merge_slots_in_range, merge_q.valid |-> merge_ok)

endmodule
