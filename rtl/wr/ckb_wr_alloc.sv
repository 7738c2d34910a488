// Entry intake: same-line compare, tracker and slot allocation, buffer writes and merges.
module ckb_wr_alloc
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter  int unsigned NumPorts = 1,
    parameter  int unsigned NumTrk   = NumWrTrk,
    localparam int unsigned TrkIdxW  = (NumTrk > 1) ? $clog2(NumTrk) : 1,
    localparam int unsigned RowAddrW = TrkIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       wline_valid_i,
    output logic       wline_ready_o,
    input  ckb_wline_t wline_i,

    // ORDERING
    output logic [  PortW-1:0] entry_port_o,
    output logic [ AxiIdW-1:0] entry_id_o,
    input  logic [   DomW-1:0] entry_dom_i,
    input  logic               entry_ordered_i,
    input  logic [   SeqW-1:0] look_seq_i,
    input  logic               look_tail_live_i,
    input  logic [TrkIdxW-1:0] look_tail_i,
    output logic               link_valid_o,
    output logic [TrkIdxW-1:0] link_trk_o,
    output logic [   DomW-1:0] link_dom_o,
    output logic               link_ordered_o,
    output logic               fail_valid_o,
    output logic [   DomW-1:0] fail_dom_o,
    output logic [   SeqW-1:0] fail_tag_o,
    input  logic [ NumDom-1:0] dom_failed_i,

    // TRACKER TABLE
    input  ckb_trk_info_t               info_i          [NumTrk],
    input  logic          [ NumTrk-1:0] busy_i,
    input  logic          [ NumTrk-1:0] line_tail_i,
    input  logic          [ NumTrk-1:0] mergeable_i,
    input  logic          [ NumTrk-1:0] freed_i,
    input  logic          [ NumTrk-1:0] ready_i,                   // commit could pick it now
    output logic                        alloc_valid_o,
    output logic          [TrkIdxW-1:0] alloc_idx_o,
    output ckb_trk_info_t               alloc_info_o,
    output logic                        alloc_wait_o,
    output logic          [TrkIdxW-1:0] alloc_wait_idx_o,
    output logic          [ NumTrk-1:0] alloc_onehot_o,
    output logic                        merge_start_o,
    output logic          [TrkIdxW-1:0] merge_idx_o,
    output logic          [WrSlotW-1:0] merge_slot_o,
    output logic                        merge_done_o,
    output logic          [ NumTrk-1:0] hold_o,                    // keep out of commit selection
    output logic          [ NumTrk-1:0] row_written_o   [     2],  // row holds data of its line
    output logic          [ NumTrk-1:0] row_blank_o     [     2],  // inverse copy of row_written_o

    // BURST TABLE
    output ckb_slot_evt_t               evt_o,
    input  logic                        free_slot_valid_i,
    input  logic          [WrSlotW-1:0] free_slot_i,
    input  logic          [WrSlotW-1:0] cur_slot_i       [NumPorts],

    // WRITE BUFFER
    output logic                wr_en_o,
    output logic [RowAddrW-1:0] wr_addr_o,
    output logic [ BufRowW-1:0] wr_data_o,
    output logic                rd_claim_o,
    output logic                rd_en_o,
    output logic [RowAddrW-1:0] rd_addr_o,
    input  logic [ BufRowW-1:0] rd_data_i,

    input logic flush_i
);

  typedef enum logic [2:0] {
    E2_ACT   = 3'd0,
    E2_ROW1  = 3'd1,
    E2_WAIT1 = 3'd2,
    E2_WAIT2 = 3'd3,
    E2_RD0   = 3'd4,
    E2_RD1   = 3'd5,
    E2_WR1   = 3'd6
  } e2_state_e;

  logic do_alloc, do_merge, do_simple;
  logic [TrkIdxW-1:0] free_trk_q;
  logic [DomW-1:0] e2_dom_q;
  logic e2_ordered_q;
  ckb_wline_t e2_q;

  // STAGE E1: COMPARE
  logic e1_valid_q;
  ckb_wline_t e1_q;
  logic e1_move;
  logic [NumTrk-1:0] compare;
  logic [NumTrk-1:0] tail_onehot;

  assign wline_ready_o = !e1_valid_q || e1_move;
  assign entry_port_o = e1_q.port;
  assign entry_id_o = e1_q.id;

  // An allocation in E2 reaches the tracker table and the chain a cycle later, so the entry
  // behind it takes its tracker, tail and sequence number from E2 instead.
  logic fwd_line, fwd_dom, fwd_tail;
  logic tail_live;
  logic [TrkIdxW-1:0] tail;
  logic [SeqW-1:0] seq;

  assign fwd_line = do_alloc && (e2_q.laddr == e1_q.laddr);
  assign fwd_dom = do_alloc && (e2_dom_q == entry_dom_i);
  assign fwd_tail = fwd_dom && e2_ordered_q;
  assign tail_live = fwd_tail || look_tail_live_i;
  assign tail = fwd_tail ? free_trk_q : look_tail_i;
  assign seq = fwd_dom ? (look_seq_i + 1'b1) : look_seq_i;

  for (genvar t = 0; t < NumTrk; t++) begin : g_cmp
    assign compare[t] = (busy_i[t] && (info_i[t].laddr == e1_q.laddr)) ||
        (fwd_line && (free_trk_q == TrkIdxW'(t)));
    assign tail_onehot[t] = (tail == TrkIdxW'(t));
  end

  // STAGE E2: ACT
  logic e2_valid_q;
  e2_state_e e2_state_q;
  logic [NumTrk-1:0] match_q;
  logic [NumTrk-1:0] cand_q;
  logic [SeqW-1:0] e2_seq_q;
  logic [TrkIdxW-1:0] e2_tail_q;
  logic free_trk_valid_q;
  logic [TrkIdxW-1:0] e2_trk_q;  // tracker written or merged into
  logic e2_done;

  assign e1_move = e1_valid_q && (!e2_valid_q || e2_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_q <= '0;
      match_q <= '0;
      cand_q <= '0;
      e2_dom_q <= '0;
      e2_ordered_q <= 1'b0;
      e2_seq_q <= '0;
      e2_tail_q <= '0;
    end else begin
      if (wline_valid_i && wline_ready_o) begin
        e1_valid_q <= 1'b1;
        e1_q <= wline_i;
      end else if (e1_move) begin
        e1_valid_q <= 1'b0;
      end
      // recomputed every cycle, so the value used by E2 is from the cycle it moved
      if (!e2_valid_q || e2_done) begin
        match_q <= compare;
        // An entry that will be dropped takes no candidate, so that a stream of them to the
        // tail's line cannot hold the tail out of commit for longer than one cycle.
        cand_q <= (e1_valid_q && entry_ordered_i && tail_live && !flush_i &&
                   !dom_failed_i[entry_dom_i] && (e1_q.kind == WL_WRITE)) ?
            (compare & tail_onehot) : '0;
        e2_dom_q <= entry_dom_i;
        e2_ordered_q <= entry_ordered_i;
        e2_seq_q <= seq;
        e2_tail_q <= tail;
      end
    end
  end

  // FREE TRACKER
  // The tracker on offer is left out of the next pick, because a tracker allocated in this cycle
  // is not busy before the next one.
  // verilator lint_off UNUSEDSIGNAL
  logic [NumTrk-1:0] free_onehot;  // the index is used
  // verilator lint_on UNUSEDSIGNAL
  logic [TrkIdxW-1:0] free_idx;
  logic free_any;
  logic [NumTrk-1:0] offered;

  always_comb begin
    offered = '0;
    offered[free_trk_q] = free_trk_valid_q;
  end

  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b0)
  ) u_free_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (~busy_i & ~offered),
      .advance_i(1'b0),
      .onehot_o (free_onehot),
      .idx_o    (free_idx),
      .valid_o  (free_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_trk_q <= '0;
      free_trk_valid_q <= 1'b0;
    end else begin
      free_trk_q <= free_idx;
      free_trk_valid_q <= free_any;
    end
  end

  // COMMIT READY
  logic [NumTrk-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_i;
    end
  end

  // HELD LINE
  // Both rows of the line written last, so a merge into that tracker needs no buffer read
  logic held_valid_q;
  logic [TrkIdxW-1:0] held_trk_q;
  logic [BufRowW-1:0] held_row_q[2];

  // ACT DECISION
  logic act;
  logic is_write, as_drop, merge_ok, merge_wait, need_slot, slot_ok, trk_ok, stall;
  logic held_hit;
  logic [WrSlotW-1:0] slot;
  logic [NumTrk-1:0] wait_vec;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumTrk-1:0] wait_onehot;  // the index is used
  // verilator lint_on UNUSEDSIGNAL
  logic [TrkIdxW-1:0] wait_idx;
  logic wait_any;

  assign act = e2_valid_q && (e2_state_q == E2_ACT);
  assign is_write = (e2_q.kind == WL_WRITE);
  assign as_drop = (e2_q.kind == WL_DROP) ||
      (is_write && (flush_i || (e2_ordered_q && dom_failed_i[e2_dom_q])));
  // Read through the candidate, which is one-hot at the tail tracker. A tracker freed in this
  // cycle is in the commit pipeline and so never mergeable, which keeps the commit stage's
  // outcome off this path.
  assign merge_ok = is_write && !as_drop && ((cand_q & mergeable_i & ~ready_q) != '0);
  // A tail that commit could pick in the cycle before takes no merge and is not held, so a stream
  // of merges never keeps a ready line from commit. The entry waits until the tail is picked or
  // not ready. The registered view keeps the commit stage's decision off the merge path.
  assign merge_wait = is_write && !as_drop && ((cand_q & mergeable_i & ready_q) != '0);
  assign held_hit = held_valid_q && (held_trk_q == e2_tail_q);
  assign need_slot = e2_q.first;
  assign slot_ok = !need_slot || free_slot_valid_i;
  logic [WrSlotW-1:0] port_slot;

  if (NumPorts > 1) begin : g_port_slot
    assign port_slot = cur_slot_i[e2_q.port];
  end else begin : g_one_slot
    assign port_slot = cur_slot_i[0];
  end

  assign slot = e2_q.first ? free_slot_i : port_slot;
  assign trk_ok = !is_write || as_drop || merge_ok || free_trk_valid_q;
  assign stall = act && (!slot_ok || !trk_ok || merge_wait);

  // the youngest busy tracker of the line, still there next cycle
  assign wait_vec = match_q & busy_i & line_tail_i & ~freed_i;

  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b0)
  ) u_wait_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wait_vec),
      .advance_i(1'b0),
      .onehot_o (wait_onehot),
      .idx_o    (wait_idx),
      .valid_o  (wait_any)
  );

  logic do_fast, do_direct, do_slow;
  logic no_old_bytes;

  // ROWS OF THE ENTRY
  logic [BufRowW-1:0] new_row[2];
  logic [1:0] row_used;  // new mask nonzero
  logic [1:0] row_full;  // new mask all ones
  logic first_row, both_rows;

  assign do_alloc = act && !stall && is_write && !as_drop && !merge_ok;
  assign do_merge = act && !stall && merge_ok;
  assign do_simple = act && !stall && (!is_write || as_drop);
  // A merge that replaces whole rows of another tail writes them as they are, with no read
  assign no_old_bytes = ((row_full | ~row_used) == 2'b11);
  assign do_fast = do_merge && held_hit;
  assign do_direct = do_merge && !held_hit && no_old_bytes;
  assign do_slow = do_merge && !held_hit && !no_old_bytes;

  assign new_row[0] = {e2_q.mask[0+:HalfBytes], e2_q.lpar[0+:HalfBytes], e2_q.data[0+:HalfW]};
  assign new_row[1] = {
    e2_q.mask[HalfBytes+:HalfBytes], e2_q.lpar[HalfBytes+:HalfBytes], e2_q.data[HalfW+:HalfW]
  };
  assign row_used[0] = (e2_q.mask[0+:HalfBytes] != '0);
  assign row_used[1] = (e2_q.mask[HalfBytes+:HalfBytes] != '0);
  assign row_full[0] = (e2_q.mask[0+:HalfBytes] == '1);
  assign row_full[1] = (e2_q.mask[HalfBytes+:HalfBytes] == '1);
  // row 0 first, row 1 alone when row 0 is empty
  assign first_row = !row_used[0];
  assign both_rows = row_used[0] && row_used[1];

  // new bytes, mask and lane parity replace the old ones lane by lane
  function automatic logic [BufRowW-1:0] merge_row(input logic [BufRowW-1:0] old_row,
                                                   input logic [BufRowW-1:0] fresh);
    logic [BufRowW-1:0] merged;
    merged = old_row;
    for (int unsigned i = 0; i < HalfBytes; i++) begin
      if (fresh[RowMaskLsb+i]) begin
        merged[RowDataLsb+8*i+:8] = fresh[RowDataLsb+8*i+:8];
        merged[RowParLsb+i] = fresh[RowParLsb+i];
        merged[RowMaskLsb+i] = 1'b1;
      end
    end
    return merged;
  endfunction

  logic [BufRowW-1:0] held_merged[2];
  logic [BufRowW-1:0] read_merged;
  logic slow_half;

  assign held_merged[0] = merge_row(held_row_q[0], new_row[0]);
  assign held_merged[1] = merge_row(held_row_q[1], new_row[1]);
  assign slow_half = (e2_state_q == E2_WR1);
  assign read_merged = merge_row(rd_data_i, slow_half ? new_row[1] : new_row[0]);

  // E2 SEQUENCE
  // A second row is written in ROW1; a tail other than the held line is read, merged and
  // written back in WAIT1 to WR1.
  logic e2_merging_q;  // the rows written belong to a merge
  logic e2_held_q;  // the second row comes from the held line

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_state_q <= E2_ACT;
      e2_q <= '0;
      e2_trk_q <= '0;
      e2_merging_q <= 1'b0;
      e2_held_q <= 1'b0;
    end else begin
      if (e1_move) begin
        e2_valid_q <= 1'b1;
        e2_state_q <= E2_ACT;
        e2_q <= e1_q;
      end else if (e2_done) begin
        e2_valid_q <= 1'b0;
        e2_state_q <= E2_ACT;
      end else if (e2_valid_q) begin
        unique case (e2_state_q)
          E2_ACT: begin
            if (do_alloc) begin
              e2_state_q <= E2_ROW1;
              e2_trk_q <= free_trk_q;
              e2_merging_q <= 1'b0;
              e2_held_q <= 1'b1;
            end else if (do_fast || do_direct) begin
              e2_state_q <= E2_ROW1;
              e2_trk_q <= e2_tail_q;
              e2_merging_q <= 1'b1;
              e2_held_q <= do_fast;
            end else if (do_slow) begin
              e2_state_q <= E2_WAIT1;
              e2_trk_q <= e2_tail_q;
              e2_merging_q <= 1'b1;
            end
          end
          E2_WAIT1: e2_state_q <= E2_WAIT2;
          E2_WAIT2: e2_state_q <= E2_RD0;
          E2_RD0:   e2_state_q <= E2_RD1;
          E2_RD1:   e2_state_q <= E2_WR1;
          default:  e2_state_q <= E2_ACT;
        endcase
      end
    end
  end

  logic one_row_done;

  assign one_row_done = (do_alloc || do_fast || do_direct) && !both_rows;
  assign e2_done = e2_valid_q && (do_simple || one_row_done || (e2_state_q == E2_ROW1) ||
                                  (e2_state_q == E2_WR1));

  // HELD LINE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_trk_q <= '0;
      held_row_q[0] <= '0;
      held_row_q[1] <= '0;
    end else begin
      if (do_alloc) begin
        held_valid_q <= 1'b1;
        held_trk_q <= free_trk_q;
        held_row_q[0] <= new_row[0];
        held_row_q[1] <= new_row[1];
      end else if (do_fast) begin
        held_row_q[0] <= held_merged[0];
        held_row_q[1] <= held_merged[1];
      end else if (e2_valid_q && (e2_state_q == E2_RD1)) begin
        held_valid_q <= 1'b1;
        held_trk_q <= e2_trk_q;
        held_row_q[0] <= read_merged;
      end else if (e2_valid_q && (e2_state_q == E2_WR1)) begin
        held_row_q[1] <= read_merged;
      end else if (freed_i[held_trk_q]) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // ROWS WRITTEN
  // A row whose mask was zero at allocation is never written, and reads as an empty row. The flag
  // is kept twice, once inverted, because a flip that empties a written row would otherwise lose
  // its bytes without a parity error.
  logic [NumTrk-1:0] row_written_q[2];
  logic [NumTrk-1:0] row_blank_q[2];
  logic [NumTrk-1:0] row_set[2];
  logic [NumTrk-1:0] row_load[2];

  for (genvar r = 0; r < 2; r++) begin : g_row_flag
    for (genvar t = 0; t < NumTrk; t++) begin : g_trk
      assign row_load[r][t] = do_alloc && (free_trk_q == TrkIdxW'(t));
      assign row_set[r][t] = ((do_fast || do_direct) && (e2_tail_q == TrkIdxW'(t)) && row_used[r]) ||
          (e2_valid_q && (e2_trk_q == TrkIdxW'(t)) &&
           (e2_state_q == ((r == 0) ? E2_RD1 : E2_WR1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_written_q[0] <= '0;
      row_written_q[1] <= '0;
      row_blank_q[0]   <= '1;
      row_blank_q[1]   <= '1;
    end else begin
      for (int unsigned r = 0; r < 2; r++) begin
        for (int unsigned t = 0; t < NumTrk; t++) begin
          if (row_load[r][t]) begin
            row_written_q[r][t] <= row_used[r];
            row_blank_q[r][t]   <= !row_used[r];
          end else if (row_set[r][t]) begin
            row_written_q[r][t] <= 1'b1;
            row_blank_q[r][t]   <= 1'b0;
          end
        end
      end
    end
  end

  assign row_written_o = row_written_q;
  assign row_blank_o = row_blank_q;

  // TRACKER TABLE
  assign alloc_valid_o = do_alloc;
  assign alloc_idx_o = free_trk_q;
  assign alloc_wait_o = wait_any;
  assign alloc_wait_idx_o = wait_idx;

  always_comb begin
    alloc_info_o = '0;
    alloc_info_o.laddr = e2_q.laddr;
    alloc_info_o.apar = e2_q.apar;
    alloc_info_o.slot = slot;
    alloc_info_o.domain = e2_dom_q;
    alloc_info_o.tag = e2_seq_q;
    alloc_info_o.ordered = e2_ordered_q;
  end

  for (genvar t = 0; t < NumTrk; t++) begin : g_alloc_onehot
    assign alloc_onehot_o[t] = do_alloc && (free_trk_q == TrkIdxW'(t));
  end

  // A merge of one row starts and ends in the same cycle
  assign merge_start_o = do_merge;
  assign merge_idx_o = do_merge ? e2_tail_q : e2_trk_q;
  assign merge_slot_o = slot;
  assign merge_done_o = ((do_fast || do_direct) && !both_rows) ||
      (e2_valid_q && e2_merging_q && ((e2_state_q == E2_ROW1) || (e2_state_q == E2_WR1)));
  // A tail that cannot take the merge is never held, because an entry stalled for a free
  // tracker would otherwise keep it from the commit that frees one.
  assign hold_o = cand_q & mergeable_i & ~ready_q & {NumTrk{act && slot_ok}};

  assign link_valid_o = do_alloc;
  assign link_trk_o = free_trk_q;
  assign link_dom_o = e2_dom_q;
  assign link_ordered_o = e2_ordered_q;

  assign fail_valid_o = do_simple && e2_ordered_q && (e2_q.kind != WL_NULL);
  assign fail_dom_o = e2_dom_q;
  assign fail_tag_o = e2_seq_q;

  // BURST TABLE
  logic merge_other;

  assign merge_other = do_merge && (info_i[e2_tail_q].slot != slot);

  always_comb begin
    evt_o = '0;
    evt_o.valid = act && !stall;
    evt_o.first = e2_q.first;
    evt_o.last = e2_q.last;
    evt_o.port = e2_q.port;
    evt_o.id = e2_q.id;
    evt_o.slot = slot;
    evt_o.open_line = do_alloc || merge_other;
    evt_o.err = as_drop && !((e2_q.kind == WL_DROP) && (e2_q.resp == AXI_RESP_DECERR));
    evt_o.decerr = as_drop && (e2_q.kind == WL_DROP) && (e2_q.resp == AXI_RESP_DECERR);
    evt_o.merge_old = merge_other;
    evt_o.old_slot = info_i[e2_tail_q].slot;
    evt_o.domain = info_i[e2_tail_q].domain;
    evt_o.tag = info_i[e2_tail_q].tag;
  end

  // WRITE BUFFER
  always_comb begin
    wr_en_o   = 1'b0;
    wr_addr_o = '0;
    wr_data_o = new_row[0];
    if (do_alloc) begin
      wr_en_o   = 1'b1;
      wr_addr_o = {free_trk_q, first_row};
      wr_data_o = new_row[first_row];
    end else if (do_fast) begin
      wr_en_o   = 1'b1;
      wr_addr_o = {e2_tail_q, first_row};
      wr_data_o = held_merged[first_row];
    end else if (do_direct) begin
      wr_en_o   = 1'b1;
      wr_addr_o = {e2_tail_q, first_row};
      wr_data_o = new_row[first_row];
    end else if (e2_valid_q && (e2_state_q == E2_ROW1)) begin
      wr_en_o   = 1'b1;
      wr_addr_o = {e2_trk_q, 1'b1};
      wr_data_o = e2_held_q ? held_row_q[1] : new_row[1];
    end else if (e2_valid_q && ((e2_state_q == E2_RD1) || (e2_state_q == E2_WR1))) begin
      wr_en_o   = 1'b1;
      wr_addr_o = {e2_trk_q, slow_half};
      wr_data_o = read_merged;
    end
  end

  assign rd_claim_o = e2_valid_q &&
      ((e2_state_q == E2_WAIT1) || (e2_state_q == E2_WAIT2) || (e2_state_q == E2_RD0));
  assign rd_en_o = e2_valid_q && ((e2_state_q == E2_RD0) || (e2_state_q == E2_RD1));
  assign rd_addr_o = {e2_trk_q, (e2_state_q == E2_RD1)};

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_alloc_free, do_alloc |-> !busy_i[free_trk_q])
  `CKB_ASSERT(a_wait_onehot, $onehot0(wait_vec))
  `CKB_ASSERT(a_wline_known, wline_valid_i |-> !$isunknown({wline_i.kind, wline_i.first,
                                                            wline_i.last, wline_i.port, wline_i.id}
                                                              ))
  `CKB_ASSERT(a_write_mask, (wline_valid_i && (wline_i.kind == WL_WRITE)) |-> (wline_i.mask != '0))
  `CKB_ASSERT(a_merge_claims_port, rd_en_o |-> $past(rd_claim_o))
  // the merge candidate is the tail tracker alone, whose index is below the table's depth
  `CKB_ASSERT(a_cand_is_tail, (cand_q & ~(NumTrk'(1) << e2_tail_q)) == '0)
  `CKB_ASSERT(a_tail_range, do_merge |-> (e2_tail_q < TrkIdxW'(NumTrk)))
  `CKB_ASSERT(a_free_range, do_alloc |-> (free_trk_q < TrkIdxW'(NumTrk)))
  // the held line is the last one written, so a merge into it must not change its tracker
  `CKB_ASSERT(a_held_busy, do_fast |-> busy_i[held_trk_q])
  `CKB_ASSERT(a_row_known, (act && is_write) |-> (row_used != '0))
  `CKB_ASSERT(a_freed_not_mergeable, (freed_i & mergeable_i) == '0)
  // a tail is held only by an entry in its act cycle that has its burst slot
  `CKB_ASSERT(a_hold_in_act, (hold_o != '0) |-> (act && slot_ok))

  // verilator lint_on SYNCASYNCNET

endmodule
