// Write burst table: line and write-ack counts per burst and B in AW order per ID.
module ckb_wr_btable
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumSlots = NumWrSlot
) (
    input logic clk_i,
    input logic rst_ni,

    // ENTRIES AND LINES
    input  ckb_slot_evt_t               evt_i,
    output logic                        free_valid_o,
    output logic          [WrSlotW-1:0] free_slot_o,
    output logic          [WrSlotW-1:0] cur_slot_o  [NumPorts],
    input  ckb_line_end_t               line_end_i,

    // WRITE-ACKS
    input  logic               wack_valid_i,
    input  logic [WrSlotW-1:0] wack_slot_i,
    input  logic [   DomW-1:0] wack_dom_i,
    input  logic [   SeqW-1:0] wack_seq_i,
    input  logic               wack_err_i,
    output logic               wack_unexpected_o,
    input  logic               force_i,
    input  logic               out_busy_i,  // a write-line or data beat still in the engine

    // B PER PORT
    output logic      [NumPorts-1:0] b_valid_o,
    input  logic      [NumPorts-1:0] b_ready_i,
    output logic      [  AxiIdW-1:0] b_id_o     [NumPorts],
    output ckb_resp_e                b_resp_o   [NumPorts],
    output ckb_obs_t                 obs_b_o,
    output logic      [NumPorts-1:0] port_idle_o,

    // WRITE-ACK TIMEOUT
    input  logic               tick_i,
    input  logic [        7:0] timeout_limit_i,
    output logic               to_valid_o,
    output logic [WrSlotW-1:0] to_idx_o,
    input  logic               to_ack_i
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned SlotSpan = 2 ** SlotIdxW;  // every value of a slot index
  localparam int unsigned CntW = 7;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // SLOT STATE
  logic [NumSlots-1:0] busy_q;
  logic [NumSlots-1:0] last_q, err_q, decerr_q, sent_q;
  logic [NumSlots-1:0] done_q;  // every line resolved, a cycle late
  logic [NumSlots-1:0] turn;  // oldest unsent burst of its ID
  logic [NumSlots-1:0] mw_q;  // completes with a line merged into a newer burst
  logic [NumSlots-1:0] head_q, pred_valid_q;
  logic [NumSlots-1:0] link_sent_q;  // copy of sent_q for the chain updates
  logic [NumSlots-1:0] to_pend_q, to_done_q;
  logic [PortW-1:0] port_q[NumSlots];
  logic [AxiIdW-1:0] id_q[NumSlots];
  logic [DomW-1:0] key_q[NumSlots];
  logic [DomW-1:0] mw_dom_q[NumSlots];
  logic [SeqW-1:0] mw_key_q[NumSlots];  // line tag, then write-line sequence number
  logic [NumSlots-1:0] mw_sent_q;  // the merged line has left as a write-line
  logic [NumSlots-1:0] drain_q;  // ended by force, waits for its write-lines to leave
  logic [CntW-1:0] open_q[NumSlots];
  logic [CntW-1:0] wacks_q[NumSlots];
  logic [SlotIdxW-1:0] pred_q[NumSlots];
  logic [7:0] age_q[NumSlots];

  // B ORDER PER ID
  logic [NumDom-1:0] key_tail_valid_q;
  logic [SlotIdxW-1:0] key_tail_q[NumDom];

  logic [NumPorts-1:0] b_fire;
  logic obs_valid;
  logic [SlotIdxW-1:0] obs_slot;
  logic [NumSlots-1:0] freed;
  logic evt_first;
  logic [DomW-1:0] evt_key;
  logic evt_tail_live;
  logic forced_q;
  logic [NumSlots-1:0] unexpected;

  // B OUTPUT STATE
  logic [NumPorts-1:0] b_valid_q;
  logic [SlotIdxW-1:0] b_slot_q[NumPorts];
  logic [NumPorts-1:0] b_sel_load;
  logic [SlotIdxW-1:0] b_sel_idx[NumPorts];
  logic [NumPorts-1:0] obs_pend_q;
  logic [SlotIdxW-1:0] obs_slot_q[NumPorts];
  ckb_resp_e obs_resp_q[NumPorts];
  logic [DomW-1:0] obs_key_q[NumPorts];
  logic [NumPorts-1:0] obs_take;
  logic [PortIdxW-1:0] obs_port;

  // SLOT READS IN RANGE
  // Slot indexes are wider than the table, so every array read by one is padded with zeros up to
  // the index's span. An index past the last slot then reads zero instead of an undefined value,
  // and the netlist can be proved against the RTL without don't-care outputs.
  logic [SlotSpan-1:0] err_view, decerr_view, link_sent_view;
  // verilator lint_off UNUSEDSIGNAL
  logic [SlotSpan-1:0] sent_view;  // read by the one-port build only
  // verilator lint_on UNUSEDSIGNAL
  logic [AxiIdW-1:0] id_view[SlotSpan];
  logic [DomW-1:0] key_view[SlotSpan];

  assign err_view = SlotSpan'(err_q);
  assign decerr_view = SlotSpan'(decerr_q);
  assign sent_view = SlotSpan'(sent_q);
  assign link_sent_view = SlotSpan'(link_sent_q);

  for (genvar s = 0; s < SlotSpan; s++) begin : g_view
    if (s < NumSlots) begin : g_slot
      assign id_view[s]  = id_q[s];
      assign key_view[s] = key_q[s];
    end else begin : g_pad
      assign id_view[s]  = '0;
      assign key_view[s] = '0;
    end
  end

  assign evt_first = evt_i.valid && evt_i.first;
  assign evt_key = (NumPorts > 1) ? {evt_i.port, evt_i.id[3:0]} : DomW'(evt_i.id);
  assign evt_tail_live = key_tail_valid_q[evt_key];

  // PER SLOT
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic evt_hit, old_hit, end_hit, end_mw, end_rekey, wack_hit, wack_mw, force_mw;
    logic [1:0] open_dec;

    assign evt_hit = evt_i.valid && (evt_i.slot == WrSlotW'(s));
    assign old_hit = evt_i.valid && evt_i.merge_old && (evt_i.old_slot == WrSlotW'(s));
    assign end_hit = line_end_i.valid && (line_end_i.slot == WrSlotW'(s));
    assign end_mw = line_end_i.valid && !line_end_i.written && mw_q[s] && !mw_sent_q[s] &&
        (mw_dom_q[s] == line_end_i.domain) && (mw_key_q[s] == line_end_i.tag);
    assign end_rekey = line_end_i.valid && line_end_i.written && mw_q[s] && !mw_sent_q[s] &&
        (mw_dom_q[s] == line_end_i.domain) && (mw_key_q[s] == line_end_i.tag);
    assign wack_hit = wack_valid_i && (wack_slot_i == WrSlotW'(s)) && busy_q[s] &&
        (wacks_q[s] != '0);
    assign wack_mw = wack_valid_i && mw_q[s] && mw_sent_q[s] && (mw_dom_q[s] == wack_dom_i) &&
        (mw_key_q[s] == wack_seq_i);
    assign force_mw = force_i && mw_q[s];
    assign open_dec = 2'(end_hit) + 2'(end_mw || wack_mw || force_mw);
    assign unexpected[s] = wack_valid_i && (wack_slot_i == WrSlotW'(s)) && !wack_hit;
    assign freed[s] = obs_valid && (obs_slot == SlotIdxW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[s] <= 1'b0;
        last_q[s] <= 1'b0;
        err_q[s] <= 1'b0;
        decerr_q[s] <= 1'b0;
        sent_q[s] <= 1'b0;
        link_sent_q[s] <= 1'b0;
        mw_q[s] <= 1'b0;
        port_q[s] <= '0;
        id_q[s] <= '0;
        key_q[s] <= '0;
        mw_dom_q[s] <= '0;
        mw_key_q[s] <= '0;
        mw_sent_q[s] <= 1'b0;
        drain_q[s] <= 1'b0;
        open_q[s] <= '0;
        wacks_q[s] <= '0;
        age_q[s] <= '0;
        to_pend_q[s] <= 1'b0;
        to_done_q[s] <= 1'b0;
      end else begin
        if (evt_hit && evt_i.first) begin
          busy_q[s] <= 1'b1;
          sent_q[s] <= 1'b0;
          link_sent_q[s] <= 1'b0;
          port_q[s] <= evt_i.port;
          id_q[s] <= evt_i.id;
          key_q[s] <= evt_key;
          last_q[s] <= evt_i.last;
          err_q[s] <= evt_i.err;
          decerr_q[s] <= evt_i.decerr;
          open_q[s] <= CntW'(evt_i.open_line);
          wacks_q[s] <= '0;
          mw_q[s] <= 1'b0;
          drain_q[s] <= 1'b0;
        end else begin
          if (freed[s]) begin
            busy_q[s] <= 1'b0;
          end
          if (evt_hit) begin
            last_q[s] <= last_q[s] || evt_i.last;
          end
          if ((evt_hit && evt_i.err) || (end_hit && !line_end_i.written) || end_mw ||
              ((wack_hit || wack_mw) && wack_err_i) || (force_i && ((wacks_q[s] != '0) || (end_hit && line_end_i.written))) ||
              force_mw) begin
            err_q[s] <= 1'b1;
          end
          if (evt_hit && evt_i.decerr) begin
            decerr_q[s] <= 1'b1;
          end
          open_q[s] <= open_q[s] + CntW'(evt_hit && evt_i.open_line) - CntW'(open_dec);
          if (force_i) begin
            wacks_q[s] <= '0;
          end else begin
            wacks_q[s] <= wacks_q[s] + CntW'(end_hit && line_end_i.written) - CntW'(wack_hit);
          end
          // A write-ack ended by force may belong to a write-line that has not left yet. The B
          // then waits until the engine has sent every write-line and data beat, so that no
          // write becomes visible after its burst was answered.
          if (force_i && ((wacks_q[s] != '0) || (end_hit && line_end_i.written) || mw_q[s])) begin
            drain_q[s] <= 1'b1;
          end else if (!out_busy_i) begin
            drain_q[s] <= 1'b0;
          end
          if (old_hit) begin
            mw_q[s] <= 1'b1;
            mw_dom_q[s] <= evt_i.domain;
            mw_key_q[s] <= evt_i.tag;
            mw_sent_q[s] <= 1'b0;
          end else if (end_mw || wack_mw || force_mw) begin
            mw_q[s] <= 1'b0;
          end else if (end_rekey) begin
            mw_key_q[s]  <= line_end_i.seq;
            mw_sent_q[s] <= 1'b1;
          end
          for (int unsigned p = 0; p < NumPorts; p++) begin
            if (b_sel_load[p] && (b_sel_idx[p] == SlotIdxW'(s))) begin
              sent_q[s] <= 1'b1;
              link_sent_q[s] <= 1'b1;
            end
          end
        end

        // write-ack age
        if ((wacks_q[s] == '0) || wack_hit) begin
          age_q[s] <= '0;
          to_done_q[s] <= 1'b0;
        end else if (tick_i && (age_q[s] != 8'hFF)) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
        if ((wacks_q[s] != '0) && !to_done_q[s] && (timeout_limit_i != '0) &&
            (age_q[s] >= timeout_limit_i)) begin
          to_pend_q[s] <= 1'b1;
          to_done_q[s] <= 1'b1;
        end else if (to_ack_i && (to_idx_o == WrSlotW'(s))) begin
          to_pend_q[s] <= 1'b0;
        end
      end
    end

    // Registered to keep the counter compares out of the B pick. A slot stays done until its B
    // is loaded, and sent_q masks it from the next cycle on.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[s] <= 1'b0;
      end else begin
        done_q[s] <= busy_q[s] && last_q[s] && !mw_q[s] && (open_q[s] == '0) &&
            (wacks_q[s] == '0) && !drain_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_q <= 1'b0;
    end else if (force_i) begin
      forced_q <= 1'b1;
    end
  end

  assign wack_unexpected_o = (|unexpected) && !forced_q && !force_i;

  // CHAIN PER ID
  // A burst may load its B once the burst ahead of it in its ID has loaded its own (sent_q), so
  // one ID answers a burst every cycle. Every term comes from a register.
  // The head and tail updates of all slots read link_sent_q, a copy of sent_q, so that sent_q
  // drives only the B picks and stays off the wide fan-out.
  // The four-port build waits for the head token itself, a cycle later, to keep the read of
  // the predecessor out of its four B picks. A 128-bit port needs four W beats a line anyway.
  for (genvar s = 0; s < NumSlots; s++) begin : g_turn
    if (NumPorts > 1) begin : g_head
      assign turn[s] = head_q[s];
    end else begin : g_early
      assign turn[s] = head_q[s] || (pred_valid_q[s] && sent_view[pred_q[s]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_tail_valid_q <= '0;
      for (int unsigned k = 0; k < NumDom; k++) begin
        key_tail_q[k] <= '0;
      end
      head_q <= '0;
      pred_valid_q <= '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pred_q[s] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < NumDom; k++) begin
        if (key_tail_valid_q[k] && link_sent_view[key_tail_q[k]]) begin
          key_tail_valid_q[k] <= 1'b0;
        end
      end
      if (evt_first) begin
        key_tail_valid_q[evt_key] <= 1'b1;
        key_tail_q[evt_key] <= SlotIdxW'(evt_i.slot);
      end
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (evt_first && (evt_i.slot == WrSlotW'(s))) begin
          head_q[s] <= !evt_tail_live;
          pred_valid_q[s] <= evt_tail_live;
          pred_q[s] <= key_tail_q[evt_key];
        end else if (pred_valid_q[s] && link_sent_view[pred_q[s]]) begin
          head_q[s] <= 1'b1;
          pred_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  // B OUTPUT PER PORT

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [NumSlots-1:0] cand;
    // verilator lint_off UNUSEDSIGNAL
    logic [NumSlots-1:0] cand_onehot;  // the index is used
    // verilator lint_on UNUSEDSIGNAL
    logic cand_any;
    ckb_resp_e resp;

    for (genvar s = 0; s < NumSlots; s++) begin : g_cand
      assign cand[s] = done_q[s] && !sent_q[s] && turn[s] && (port_q[s] == PortW'(p));
    end

    ckb_wr_pick #(
        .N     (NumSlots),
        .Rotate(1'b1)
    ) u_b_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (cand),
        .advance_i(b_sel_load[p]),
        .onehot_o (cand_onehot),
        .idx_o    (b_sel_idx[p]),
        .valid_o  (cand_any)
    );

    assign b_sel_load[p] = cand_any && (!b_valid_q[p] || b_fire[p]) &&
        !(obs_pend_q[p] && !obs_take[p]) && !((NumPorts > 1) && b_fire[p]);
    assign b_fire[p] = b_valid_q[p] && b_ready_i[p];
    assign resp = decerr_view[b_slot_q[p]] ? AXI_RESP_DECERR :
        (err_view[b_slot_q[p]] ? AXI_RESP_SLVERR : AXI_RESP_OKAY);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        b_valid_q[p]  <= 1'b0;
        b_slot_q[p]   <= '0;
        obs_pend_q[p] <= 1'b0;
        obs_slot_q[p] <= '0;
        obs_resp_q[p] <= AXI_RESP_OKAY;
        obs_key_q[p]  <= '0;
      end else begin
        if (b_sel_load[p]) begin
          b_valid_q[p] <= 1'b1;
          b_slot_q[p]  <= b_sel_idx[p];
        end else if (b_fire[p]) begin
          b_valid_q[p] <= 1'b0;
        end
        if (b_fire[p]) begin
          obs_pend_q[p] <= 1'b1;
          obs_slot_q[p] <= b_slot_q[p];
          obs_resp_q[p] <= resp;
          obs_key_q[p]  <= key_view[b_slot_q[p]];
        end else if (obs_take[p]) begin
          obs_pend_q[p] <= 1'b0;
        end
      end
    end

    assign b_valid_o[p] = b_valid_q[p];
    assign b_id_o[p] = id_view[b_slot_q[p]];
    assign b_resp_o[p] = resp;
  end

  // A B handshake is reported and frees its slot one port per cycle. With several ports a port
  // loads its next B only after its report is out, so no report is overwritten.

  // rotating start, so a busy port cannot hold back the reports of the others
  logic [PortIdxW-1:0] obs_start_q;

  always_comb begin
    obs_take = '0;
    obs_port = '0;
    for (int k = NumPorts - 1; k >= 0; k--) begin
      logic [PortIdxW-1:0] p;
      p = PortIdxW'((int'(obs_start_q) + k) % NumPorts);
      if (obs_pend_q[p]) begin
        obs_take = '0;
        obs_take[p] = 1'b1;
        obs_port = p;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_start_q <= '0;
    end else if (obs_valid) begin
      obs_start_q <= (NumPorts > 1) ? PortIdxW'((int'(obs_port) + 1) % NumPorts) : '0;
    end
  end

  assign obs_valid = |obs_take;
  assign obs_slot  = obs_slot_q[obs_port];

  always_comb begin
    obs_b_o = '0;
    obs_b_o.valid = obs_valid;
    obs_b_o.domain = obs_key_q[obs_port];
    obs_b_o.txn = TxnW'(obs_slot_q[obs_port]);
    obs_b_o.err = (obs_resp_q[obs_port] != AXI_RESP_OKAY);
  end

  // CURRENT AND FREE SLOTS
  // verilator lint_off UNUSEDSIGNAL
  logic [NumSlots-1:0] free_onehot;  // the index is used
  logic [NumSlots-1:0] to_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic [SlotIdxW-1:0] free_idx;
  logic free_any;
  logic [WrSlotW-1:0] cur_slot_q[NumPorts];

  // The slot on offer is left out of the next pick, so a slot taken this cycle is never offered
  // again; the pick stays clear of this cycle's entry.
  logic [NumSlots-1:0] offered;

  always_comb begin
    offered = '0;
    offered[free_slot_o] = free_valid_o;
  end

  ckb_wr_pick #(
      .N     (NumSlots),
      .Rotate(1'b0)
  ) u_free_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (~busy_q & ~offered),
      .advance_i(1'b0),
      .onehot_o (free_onehot),
      .idx_o    (free_idx),
      .valid_o  (free_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o <= 1'b0;
      free_slot_o  <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        cur_slot_q[p] <= '0;
      end
    end else begin
      free_valid_o <= free_any;
      free_slot_o  <= WrSlotW'(free_idx);
      if (evt_first) begin
        cur_slot_q[PortIdxW'(evt_i.port)] <= evt_i.slot;
      end
    end
  end

  assign cur_slot_o = cur_slot_q;

  always_comb begin
    port_idle_o = '1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (busy_q[s]) begin
        port_idle_o[PortIdxW'(port_q[s])] = 1'b0;
      end
    end
  end

  // TIMEOUT REPORT
  logic [SlotIdxW-1:0] to_idx;

  ckb_wr_pick #(
      .N     (NumSlots),
      .Rotate(1'b0)
  ) u_to_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (to_pend_q),
      .advance_i(to_ack_i),
      .onehot_o (to_onehot),
      .idx_o    (to_idx),
      .valid_o  (to_valid_o)
  );

  assign to_idx_o = WrSlotW'(to_idx);

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  // The payload is declared outside the loop. Verilator 5.052 takes the past value of a signal
  // declared inside a generate loop from the loop's first pass, so ports 1 to 3 were compared
  // with port 0.
  logic [NumPorts-1:0][AxiIdW+1:0] b_payload;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_sva
    assign b_payload[p] = {b_id_o[p], b_resp_o[p]};
    `CKB_ASSERT_HANDSHAKE(a_b_hs, b_valid_o[p], b_ready_i[p], b_payload[p])
    `CKB_ASSERT(a_b_acked,
                b_valid_o[p] |-> ((open_q[b_slot_q[p]] == '0) && (wacks_q[b_slot_q[p]] == '0)))
    `CKB_ASSERT(a_b_slot_range, b_valid_q[p] |-> (b_slot_q[p] < SlotIdxW'(NumSlots)))
  end
  // indexes of slot and port arrays stay below their depth wherever the value read is used
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_sva
    `CKB_ASSERT(a_pred_range, pred_valid_q[s] |-> (pred_q[s] < SlotIdxW'(NumSlots)))
  end
  for (genvar k = 0; k < NumDom; k++) begin : g_key_sva
    `CKB_ASSERT(a_key_tail_range, key_tail_valid_q[k] |-> (key_tail_q[k] < SlotIdxW'(NumSlots)))
  end
  `CKB_ASSERT(a_obs_port_range, obs_valid |-> (int'(obs_port) < NumPorts))
  `CKB_ASSERT(a_first_free, evt_first |-> !busy_q[evt_i.slot])
  `CKB_ASSERT(a_evt_busy, (evt_i.valid && !evt_i.first) |-> busy_q[evt_i.slot])
  `CKB_ASSERT(a_link_sent_copy, link_sent_q == sent_q)
  `CKB_ASSERT(a_end_busy,
              line_end_i.valid |-> (busy_q[line_end_i.slot] && (open_q[line_end_i.slot] != '0)))

  // verilator lint_on SYNCASYNCNET

endmodule
