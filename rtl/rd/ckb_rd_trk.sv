// Read tracker table with per-ID return lists, data arrival, forced ends and timeouts.
module ckb_rd_trk
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumTrk = NumRdTrk,
    localparam int unsigned KeyW = 6,
    localparam int unsigned AgeW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input  logic                     alloc_i,
    input  logic       [ NumTrk-1:0] alloc_sel_i,    // tracker taken, one-hot
    input  logic       [   TrkW-1:0] alloc_trk_i,    // index of alloc_sel_i, for the checks
    input  ckb_rline_t               alloc_piece_i,
    input  logic       [RdSlotW-1:0] alloc_slot_i,
    output logic       [ NumTrk-1:0] free_any_o,     // usable by an error piece
    output logic       [ NumTrk-1:0] free_read_o,    // usable by a read-once

    // READ-ONCE SENT
    input logic            issued_i,
    input logic [TrkW-1:0] issued_trk_i,

    // DATA IN, REGISTERED
    input  logic                      dat_valid_i,
    input  logic         [NumTrk-1:0] dat_trk_i,    // tracker named by txn, one-hot or none
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_dat_hdr_t              dat_hdr_i,    // reserved bits unused
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      dat_perr_i,
    output logic                      dat_write_o,

    // RETURN
    output logic       [  NumTrk-1:0] cand_o    [NumPorts],
    input  logic       [  NumTrk-1:0] sel_i     [NumPorts],  // one-hot or none
    input  logic       [NumPorts-1:0] done_i,
    input  logic       [    TrkW-1:0] done_trk_i[NumPorts],
    output ckb_rline_t                piece_o   [  NumTrk],
    output logic       [ RdSlotW-1:0] slot_o    [  NumTrk],
    output logic       [  NumTrk-1:0] zero_o,                // return zero data
    output ckb_resp_e                 resp_o    [  NumTrk],

    // FLUSH AND SAFETY
    input  logic                  force_i,
    output logic                  waiting_o,
    input  logic                  tick_i,
    input  logic       [AgeW-1:0] timeout_limit_i,
    output ckb_fault_t            fault_o
);

  // Only the port and ID of a piece form its key
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [KeyW-1:0] key_of(input ckb_rline_t piece);
    if (NumPorts == 1) begin
      return KeyW'(piece.id);
    end
    return {piece.port, piece.id[3:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // TRACKER STATE
  logic [NumTrk-1:0] busy_q, busy_d;
  logic [NumTrk-1:0] issued_q, issued_d;
  logic [1:0] got_q [NumTrk];
  logic [1:0] got_d [NumTrk];
  logic [1:0] late_q[NumTrk];  // beats of a forced end still to be dropped
  logic [1:0] late_d[NumTrk];
  logic [NumTrk-1:0] zero_q, zero_d;
  logic [NumTrk-1:0] slverr_q, slverr_d;
  logic [NumTrk-1:0] head_q, head_d;
  logic [NumTrk-1:0] sel_q, sel_d;
  logic [NumTrk-1:0] has_prev_q, has_prev_d;  // head passes on when the previous piece is picked
  logic [NumPorts-1:0] picked_q;  // a piece of the port was picked in the last cycle
  logic [TrkW-1:0] picked_trk_q[NumPorts];
  logic [TrkW-1:0] picked_trk_d[NumPorts];
  logic [TrkW-1:0] prev_q[NumTrk];
  logic [TrkW-1:0] prev_d[NumTrk];
  logic [AgeW-1:0] age_q [NumTrk];
  logic [AgeW-1:0] age_d [NumTrk];
  logic [NumTrk-1:0] to_seen_q, to_seen_d;
  logic [NumTrk-1:0] to_pend_q, to_pend_d;
  ckb_rline_t               piece_q[NumTrk];
  logic       [RdSlotW-1:0] slot_q [NumTrk];

  logic [NumTrk-1:0] is_tail_q, is_tail_d;  // newest piece of its key

  logic [NumTrk-1:0] complete;
  logic [NumTrk-1:0] waiting;
  logic [NumTrk-1:0] sel_any;
  logic [NumTrk-1:0] pass;
  logic [  KeyW-1:0] alloc_key;
  logic [  TrkW-1:0] alloc_tail;
  logic [NumTrk-1:0] key_match;
  logic [NumTrk-1:0] linkable;
  logic              alloc_link;
  logic [NumTrk-1:0] dat_late_hit;
  logic [NumTrk-1:0] dat_accept_hit;
  logic [       1:0] dat_beat;
  logic [       1:0] got_now        [NumTrk];
  logic              dat_late;
  logic              dat_accept;
  logic              dat_proto;
  logic              to_any;
  logic [  TrkW-1:0] to_trk;
  ckb_fault_t fault_q, fault_d;

  for (genvar t = 0; t < NumTrk; t++) begin : g_status
    assign complete[t] = zero_q[t] || (got_q[t] == 2'b11);
    assign waiting[t] = busy_q[t] && !complete[t];
    assign free_any_o[t] = !busy_q[t];
    assign free_read_o[t] = !busy_q[t] && (late_q[t] == 2'b00);
    assign piece_o[t] = piece_q[t];
    assign slot_o[t] = slot_q[t];
    assign zero_o[t] = zero_q[t];
    assign resp_o[t] = slverr_q[t] ? AXI_RESP_SLVERR : (zero_q[t] ? piece_q[t].resp : AXI_RESP_OKAY);
  end

  assign waiting_o = |waiting;

  // RETURN CANDIDATES
  // A piece whose predecessor was picked in the last cycle is offered at once, while its head bit
  // follows a cycle later. The pick itself then only sets bits and never walks a list. Each
  // tracker compares its predecessor with the registered index of every port's last pick, which
  // is the same as testing the predecessor's select bit, because a piece with a predecessor
  // passes on in the cycle after that pick.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      picked_trk_d[p] = '0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        picked_trk_d[p] = picked_trk_d[p] | (sel_i[p][t] ? TrkW'(t) : '0);
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      pass[t] = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        pass[t] = pass[t] || (picked_q[p] && (picked_trk_q[p] == prev_q[t]));
      end
      pass[t] = pass[t] && has_prev_q[t];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_cand
    for (genvar t = 0; t < NumTrk; t++) begin : g_trk
      assign cand_o[p][t] = busy_q[t] && (head_q[t] || pass[t]) && !sel_q[t] && complete[t] &&
          ((NumPorts == 1) || (piece_q[t].port == PortW'(p)));
    end
  end

  always_comb begin
    sel_any = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sel_any = sel_any | sel_i[p];
    end
  end

  // DATA CHECK
  // Each tracker tests the beat against its own state, so no tracker index is decoded here.
  assign dat_beat = dat_hdr_i.beat ? 2'b10 : 2'b01;

  for (genvar t = 0; t < NumTrk; t++) begin : g_dat
    assign dat_late_hit[t] = dat_valid_i && dat_trk_i[t] && ((late_q[t] & dat_beat) != '0);
    assign dat_accept_hit[t] = dat_valid_i && dat_trk_i[t] && ((late_q[t] & dat_beat) == '0) &&
        busy_q[t] && !zero_q[t] && issued_q[t] && ((got_q[t] & dat_beat) == '0);
    assign got_now[t] = dat_accept_hit[t] ? (got_q[t] | dat_beat) : got_q[t];
  end

  assign dat_late = |dat_late_hit;
  assign dat_accept = |dat_accept_hit;
  assign dat_proto = dat_valid_i && !dat_late && !dat_accept;
  assign dat_write_o = dat_accept;

  // LIST LINK
  // Every tracker compares its key with the new piece, so the link needs no table lookup. The
  // newest piece of a key takes a successor only while it is not picked, so nothing changes on
  // a pick. A tail bit left on a free tracker is harmless because busy is tested too.
  assign alloc_key = key_of(alloc_piece_i);

  for (genvar t = 0; t < NumTrk; t++) begin : g_link
    assign key_match[t] = busy_q[t] && (key_of(piece_q[t]) == alloc_key);
    assign linkable[t]  = key_match[t] && is_tail_q[t] && !sel_q[t];
  end

  assign alloc_link = (linkable != '0);

  always_comb begin
    alloc_tail = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      alloc_tail = alloc_tail | (linkable[t] ? TrkW'(t) : '0);
    end
  end

  // NEXT STATE
  always_comb begin
    busy_d = busy_q;
    issued_d = issued_q;
    got_d = got_q;
    late_d = late_q;
    zero_d = zero_q;
    slverr_d = slverr_q;
    head_d = head_q;
    sel_d = sel_q;
    has_prev_d = has_prev_q;
    prev_d = prev_q;
    age_d = age_q;
    to_seen_d = to_seen_q;
    to_pend_d = to_pend_q;
    is_tail_d = is_tail_q;

    // read-once sent
    if (issued_i) begin
      issued_d[issued_trk_i] = 1'b1;
    end

    // data beat in
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (dat_late_hit[t]) begin
        late_d[t] = late_q[t] & ~dat_beat;
      end
      got_d[t] = got_now[t];
      if (dat_accept_hit[t] && (dat_hdr_i.err || dat_perr_i)) begin
        slverr_d[t] = 1'b1;
      end
    end

    // head passes to the next piece of the key
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (pass[t]) begin
        head_d[t] = 1'b1;
        has_prev_d[t] = 1'b0;
      end
    end

    // selection
    sel_d  = sel_d | sel_any;
    head_d = head_d & ~sel_any;

    // last beat issued
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (done_i[p]) begin
        busy_d[done_trk_i[p]] = 1'b0;
        sel_d[done_trk_i[p]]  = 1'b0;
      end
    end

    // allocation links behind the tail of its ID
    if (alloc_i) begin
      is_tail_d = is_tail_d & ~key_match;
    end
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (alloc_sel_i[t]) begin
        busy_d[t] = 1'b1;
        issued_d[t] = 1'b0;
        got_d[t] = 2'b00;
        zero_d[t] = alloc_piece_i.err || force_i;
        slverr_d[t] = !alloc_piece_i.err && force_i;
        sel_d[t] = 1'b0;
        age_d[t] = '0;
        to_seen_d[t] = 1'b0;
        head_d[t] = !alloc_link;
        has_prev_d[t] = alloc_link;
        prev_d[t] = alloc_tail;
        is_tail_d[t] = 1'b1;
      end
    end

    // forced end
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (force_i && busy_q[t] && !zero_q[t] && (got_now[t] != 2'b11)) begin
        zero_d[t]   = 1'b1;
        slverr_d[t] = 1'b1;
        late_d[t]   = issued_q[t] ? ~got_now[t] : 2'b00;
      end
    end

    // Ages follow the registered beats, so a beat arriving now stops the age a cycle later.
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (waiting[t] && !force_i) begin
        if (tick_i && (age_q[t] != '1)) begin
          age_d[t] = age_q[t] + 1'b1;
        end
        // A limit of zero turns the timeout off
        if (!to_seen_q[t] && (timeout_limit_i != '0) && (age_q[t] >= timeout_limit_i)) begin
          to_seen_d[t] = 1'b1;
          to_pend_d[t] = 1'b1;
        end
      end
    end

    // one timeout reported per cycle
    if (!dat_proto && to_any) begin
      to_pend_d[to_trk] = 1'b0;
    end
  end

  // TIMEOUT REPORT
  always_comb begin
    to_any = 1'b0;
    to_trk = '0;
    for (int t = NumTrk - 1; t >= 0; t--) begin
      if (to_pend_q[t]) begin
        to_any = 1'b1;
        to_trk = TrkW'(t);
      end
    end
  end

  // Protocol faults win the shared fault output; a pending timeout waits a cycle.
  always_comb begin
    fault_d = '0;
    if (dat_proto) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FC_PROTO;
      fault_d.index = dat_hdr_i.txn;
    end else if (to_any) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FC_TO_RDATA;
      fault_d.index = 8'(to_trk);
    end
  end

  assign fault_o = fault_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      issued_q <= '0;
      zero_q <= '0;
      slverr_q <= '0;
      head_q <= '0;
      sel_q <= '0;
      has_prev_q <= '0;
      picked_q <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        picked_trk_q[p] <= '0;
      end
      is_tail_q <= '0;
      to_seen_q <= '0;
      to_pend_q <= '0;
      fault_q <= '0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        got_q[t]  <= '0;
        late_q[t] <= '0;
        prev_q[t] <= '0;
        age_q[t]  <= '0;
      end
    end else begin
      busy_q <= busy_d;
      issued_q <= issued_d;
      got_q <= got_d;
      late_q <= late_d;
      zero_q <= zero_d;
      slverr_q <= slverr_d;
      head_q <= head_d;
      sel_q <= sel_d;
      has_prev_q <= has_prev_d;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        picked_q[p] <= (sel_i[p] != '0);
        picked_trk_q[p] <= picked_trk_d[p];
      end
      prev_q <= prev_d;
      age_q <= age_d;
      to_seen_q <= to_seen_d;
      to_pend_q <= to_pend_d;
      is_tail_q <= is_tail_d;
      fault_q <= fault_d;
    end
  end

  // Piece fields carry no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (alloc_sel_i[t]) begin
        piece_q[t] <= alloc_piece_i;
        slot_q[t]  <= alloc_slot_i;
      end
    end
  end

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_alloc_free, alloc_i |-> !busy_q[alloc_trk_i])
  `CKB_ASSERT(a_alloc_range, alloc_i |-> (alloc_trk_i < TrkW'(NumTrk)))
  `CKB_ASSERT(a_alloc_sel, alloc_sel_i == (alloc_i ? (NumTrk'(1) << alloc_trk_i) : '0))
  `CKB_ASSERT(a_issue_busy, issued_i |-> busy_q[issued_trk_i] && !issued_q[issued_trk_i])
  `CKB_COVER(c_link_at_select, alloc_i && alloc_link && sel_any[alloc_tail])
  `CKB_ASSERT(a_one_tail, alloc_i |-> $onehot0(linkable))
  `CKB_COVER(c_late_drop, dat_valid_i && dat_late)
  `CKB_COVER(c_force_half, force_i && (got_q[0] == 2'b01) && busy_q[0] && !zero_q[0])
  `CKB_ASSERT(a_dat_onehot, dat_valid_i |-> $onehot0(dat_trk_i))
  for (genvar t = 0; t < NumTrk; t++) begin : g_list_check
    `CKB_ASSERT(a_prev_busy, has_prev_q[t] |-> busy_q[t] && busy_q[prev_q[t]] && !head_q[t])
    `CKB_ASSERT(a_one_successor, alloc_i && alloc_link && has_prev_q[t] |-> prev_q[t] != alloc_tail)
    `CKB_ASSERT(a_prev_in_range, has_prev_q[t] |-> (prev_q[t] < TrkW'(NumTrk)))
    `CKB_ASSERT(a_pass_prev, pass[t] == (has_prev_q[t] && sel_q[prev_q[t]]))
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    `CKB_ASSERT(a_sel_cand, (sel_i[p] & ~cand_o[p]) == '0)
    `CKB_ASSERT(a_sel_onehot, $onehot0(sel_i[p]))
    `CKB_ASSERT(a_done_sel, done_i[p] |-> busy_q[done_trk_i[p]] && sel_q[done_trk_i[p]])
  end

endmodule
