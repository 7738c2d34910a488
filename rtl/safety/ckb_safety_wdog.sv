// Ordering watchdog on write-lines, write-acks and B responses seen at the unit boundaries.
module ckb_safety_wdog
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ckb_obs_t obs_wrline_i,
    input ckb_obs_t obs_wack_i,
    input ckb_obs_t obs_b_i,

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
  always_comb begin
    b_cnt = '0;
    for (int unsigned slot = 0; slot < NumWrSlot; slot++) begin
      if (b_slot == WrSlotW'(slot)) begin
        b_cnt = slot_cnt_q[slot];
      end
    end
    if (wa_slot_ok && (wa_slot == b_slot) && (b_cnt != '0)) begin
      b_cnt = b_cnt - 1'b1;
    end
  end

  assign b_err = b_slot_ok && (b_cnt != '0);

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

endmodule
