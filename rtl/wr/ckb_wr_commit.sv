// Commit selection and the write-line, data and release pipeline.
module ckb_wr_commit
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter  int unsigned NumPorts = 1,
    parameter  int unsigned NumTrk   = NumWrTrk,
    localparam int unsigned TrkIdxW  = (NumTrk > 1) ? $clog2(NumTrk) : 1,
    localparam int unsigned RowAddrW = TrkIdxW + 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] weight_i[NumPorts], // commit picks per turn of each port

    // TRACKER TABLE
    input  logic          [ NumTrk-1:0] rdy_write_i,
    input  logic          [ NumTrk-1:0] rdy_rel_i,
    input  logic          [ NumTrk-1:0] rdy_retry_i,
    input  logic          [ NumTrk-1:0] rdy_silent_i,
    input  logic          [ NumTrk-1:0] urgent_i,
    input  logic          [ NumTrk-1:0] hold_i,
    output logic          [ NumTrk-1:0] ready_o,               // could be picked but for the hold
    input  ckb_trk_info_t               info_i      [NumTrk],
    output logic                        pick_valid_o,
    output logic          [TrkIdxW-1:0] pick_idx_o,
    output logic                        pass_valid_o,
    output logic          [TrkIdxW-1:0] pass_trk_o,
    output logic                        done_valid_o,
    output logic          [TrkIdxW-1:0] done_idx_o,
    output logic                        done_end_o,

    // WRITE BUFFER READ PORT
    input  logic                rd_claim_i,  // the merge takes the port
    output logic                rd_en_o,
    output logic [RowAddrW-1:0] rd_addr_o,
    input  logic [ BufRowW-1:0] rd_data_i,

    // RELEASE CLASS AND DATA OUT
    output logic                         rel_valid_o,
    input  logic                         rel_ready_i,
    output ckb_flit_t                    rel_flit_o,
    output logic         [AddrBytes-1:0] rel_apar_o,
    output logic                         dato_valid_o,
    input  logic                         dato_ready_i,
    output ckb_dat_hdr_t                 dato_hdr_o,
    output logic         [    HalfW-1:0] dato_data_o,
    output logic         [HalfBytes-1:0] dato_par_o,

    // OUTCOME
    output ckb_line_end_t               line_end_o,
    output logic                        fail_valid_o,
    output logic          [   DomW-1:0] fail_dom_o,
    output logic          [   SeqW-1:0] fail_tag_o,
    input  logic          [ NumDom-1:0] dom_failed_i,
    input  logic          [   SeqW-1:0] dom_fail_tag_i [NumDom],
    output logic                        par_fault_o,
    output logic          [TrkIdxW-1:0] par_fault_idx_o,

    // WRITE-ACK COUNT
    input logic wack_valid_i,
    input logic wack_clear_i,

    input  logic link_up_i,
    input  logic link_lost_i,
    output logic quiet_o,
    output logic out_busy_o  // a write in the pipeline or a flit in the out queues
);

  localparam int unsigned RelDepth = 4;
  localparam int unsigned DatLines = 4;
  localparam int unsigned HeldW = 4;
  localparam int unsigned BeatW = HalfW + HalfBytes;
  localparam int unsigned LineDatW = WrSlotW + 2 * (HalfW + HalfBytes);

  typedef struct packed {
    logic valid;
    ckb_opk_e kind;
    logic [TrkIdxW-1:0] trk;
    ckb_trk_info_t info;
    logic held_rel;  // counted in held_rel_q
    logic held_dat;  // two beats counted in held_dat_q
  } commit_op_t;

  // QUEUE ROOM AND LIMITS
  // A pick reserves its place in the out queues. Credits are checked where the flits leave, in
  // the fabric port, so a credit pulse is spent two cycles after it reaches the pins.
  logic [HeldW-1:0] held_rel_q, held_rel_d;
  logic [HeldW-1:0] held_dat_q, held_dat_d;
  logic [6:0] wack_out_q, wack_out_d;
  logic [1:0] pipe_writes;
  logic can_rel, can_write;

  // Registered, so they lag the counters by a cycle. Picks are two cycles apart, so the flags
  // seen by a pick already count the pick before it.
  logic can_rel_q, can_write_q;

  assign can_rel   = can_rel_q;
  assign can_write = can_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_rel_q   <= 1'b0;
      can_write_q <= 1'b0;
    end else begin
      can_rel_q <= (held_rel_q < HeldW'(RelDepth));
      can_write_q <= (held_rel_q < HeldW'(RelDepth)) &&
          (held_dat_q <= HeldW'(2 * DatLines - 2)) &&
          ((wack_out_q + 7'(pipe_writes)) < 7'(MaxWackOutstanding));
    end
  end

  // PICK
  commit_op_t a_q, b_q;
  logic a_phase_q, b_phase_q;
  logic pick_allowed;
  logic [NumTrk-1:0] eligible, eligible_urgent, eligible_turn;
  logic [NumTrk-1:0] turn_mask_q;  // trackers of the port whose turn it is
  // verilator lint_off UNUSEDSIGNAL
  // the pickers' one-hot outputs are not needed here, only their indices
  logic [NumTrk-1:0] urgent_onehot, turn_onehot, any_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic [TrkIdxW-1:0] urgent_idx, turn_idx, any_idx;
  logic urgent_any, turn_any, any_any;
  logic pick;
  logic [TrkIdxW-1:0] pick_idx;
  commit_op_t pick_op;

  // No tracker owns a line while the link is down, so only silent ends are picked then, and they
  // must go on, so that every burst is answered while the link stays down.
  assign pick_allowed = !(a_q.valid && !a_phase_q) && !rd_claim_i && !link_lost_i;
  assign ready_o = (rdy_write_i & {NumTrk{can_write}}) |
      ((rdy_rel_i | rdy_retry_i) & {NumTrk{can_rel}}) | rdy_silent_i;
  assign eligible = ready_o & ~hold_i;
  assign eligible_urgent = eligible & urgent_i;
  assign eligible_turn = eligible & turn_mask_q;

  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b0)
  ) u_urgent_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible_urgent),
      .advance_i(1'b0),
      .onehot_o (urgent_onehot),
      .idx_o    (urgent_idx),
      .valid_o  (urgent_any)
  );

  // The port whose turn it is goes first, and within it the tracker after the last winner.
  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b1)
  ) u_normal_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible_turn),
      .advance_i(pick && !urgent_any && turn_any),
      .onehot_o (turn_onehot),
      .idx_o    (turn_idx),
      .valid_o  (turn_any)
  );

  // Any other port when the turn's port has nothing ready
  ckb_wr_pick #(
      .N     (NumTrk),
      .Rotate(1'b0)
  ) u_any_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(1'b0),
      .onehot_o (any_onehot),
      .idx_o    (any_idx),
      .valid_o  (any_any)
  );

  assign pick = pick_allowed && any_any;
  assign pick_idx = urgent_any ? urgent_idx : (turn_any ? turn_idx : any_idx);
  assign pick_valid_o = pick;
  assign pick_idx_o = pick_idx;

  // PORT TURNS
  // A port keeps its turn for its weight in picks while it has a tracker ready. The turn moves in
  // the cycle after a pick, from registered state only, and its mask is ready for the next pick
  // two cycles after the last.
  if (NumPorts > 1) begin : g_turns
    localparam int unsigned PortIdxW = $clog2(NumPorts);

    logic [PortIdxW-1:0] turn_q, turn_d, next_port;
    logic [3:0] left_q;
    logic pick_q, turn_hit_q, turn_move;
    logic [NumPorts-1:0] port_ready, port_ready_q;
    logic [PortIdxW-1:0] trk_port[NumTrk];

    for (genvar t = 0; t < NumTrk; t++) begin : g_trk_port
      assign trk_port[t] = info_i[t].domain[DomW-1-:PortIdxW];
    end

    for (genvar p = 0; p < NumPorts; p++) begin : g_ready
      logic [NumTrk-1:0] member;

      for (genvar t = 0; t < NumTrk; t++) begin : g_member
        assign member[t] = (trk_port[t] == PortIdxW'(p));
      end

      assign port_ready[p] = ((eligible & member) != '0);
    end

    // first port after the turn's own with a ready tracker, else simply the next one
    always_comb begin
      next_port = turn_q + 1'b1;
      for (int unsigned k = NumPorts - 1; k >= 1; k--) begin
        if (port_ready_q[PortIdxW'(turn_q+PortIdxW'(k))]) begin
          next_port = PortIdxW'(turn_q + PortIdxW'(k));
        end
      end
    end

    assign turn_move = pick_q && !(turn_hit_q && (left_q != '0));
    assign turn_d = turn_move ? next_port : turn_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_q <= 1'b0;
        turn_hit_q <= 1'b0;
        port_ready_q <= '0;
        turn_q <= '0;
        left_q <= '0;
        turn_mask_q <= '0;
      end else begin
        pick_q <= pick;
        turn_hit_q <= pick && turn_any;
        port_ready_q <= port_ready;
        if (turn_move) begin
          left_q <= (weight_i[next_port] == '0) ? '0 : weight_i[next_port] - 1'b1;
        end else if (pick_q) begin
          left_q <= left_q - 1'b1;
        end
        turn_q <= turn_d;
        for (int unsigned t = 0; t < NumTrk; t++) begin
          turn_mask_q[t] <= (trk_port[t] == turn_d);
        end
      end
    end
  end else begin : g_one_port
    // verilator lint_off UNUSEDSIGNAL
    logic [3:0] unused_weight;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_weight = weight_i[0];
    assign turn_mask_q   = '1;
  end

  always_comb begin
    pick_op = '0;
    pick_op.valid = pick;
    pick_op.trk = pick_idx;
    pick_op.info = info_i[pick_idx];
    if (rdy_silent_i[pick_idx]) begin
      pick_op.kind = OPK_SILENT;
    end else if (rdy_rel_i[pick_idx]) begin
      pick_op.kind = OPK_REL;
    end else if (rdy_retry_i[pick_idx]) begin
      pick_op.kind = OPK_RETRY;
    end else begin
      pick_op.kind = OPK_WRITE;
    end
    pick_op.held_rel = (pick_op.kind != OPK_SILENT);
    pick_op.held_dat = (pick_op.kind == OPK_WRITE);
  end

  // READ STAGES
  // A reads row 0 then row 1; B sees row 1 arrive and then decides.
  logic [BufRowW-1:0] row0_q, row1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      b_q <= '0;
      a_phase_q <= 1'b0;
      b_phase_q <= 1'b0;
    end else begin
      if (a_q.valid && !a_phase_q) begin
        a_phase_q <= 1'b1;
      end else begin
        a_q <= pick_op;
        a_phase_q <= 1'b0;
      end
      if (a_q.valid && a_phase_q) begin
        b_q <= a_q;
        b_phase_q <= 1'b0;
      end else if (b_q.valid && !b_phase_q) begin
        b_phase_q <= 1'b1;
      end else begin
        b_q <= '0;
        b_phase_q <= 1'b0;
      end
      if (link_lost_i) begin
        a_q.held_rel <= 1'b0;
        a_q.held_dat <= 1'b0;
        b_q.held_rel <= 1'b0;
        b_q.held_dat <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_q.valid && a_phase_q) begin
      row0_q <= rd_data_i;
    end
    if (b_q.valid && !b_phase_q) begin
      row1_q <= rd_data_i;
    end
  end

  assign rd_en_o = a_q.valid && (a_q.kind == OPK_WRITE);
  assign rd_addr_o = {a_q.trk, a_phase_q};

  assign pass_valid_o = a_q.valid && !a_phase_q && (a_q.kind != OPK_RETRY);
  assign pass_trk_o = a_q.trk;

  // DECIDE
  logic [SeqW-1:0] issue_seq_q[NumDom];
  logic decide;
  logic [HalfBytes-1:0] lane_bad0, lane_bad1;
  logic par_err, dom_fail, lost, written, send_rel;

  for (genvar i = 0; i < HalfBytes; i++) begin : g_lane
    assign lane_bad0[i] = !(^{row0_q[RowDataLsb+8*i+:8], row0_q[RowMaskLsb+i], row0_q[RowParLsb+i]});
    assign lane_bad1[i] = !(^{row1_q[RowDataLsb+8*i+:8], row1_q[RowMaskLsb+i], row1_q[RowParLsb+i]});
  end

  assign decide = b_q.valid && b_phase_q;
  assign lost = !link_up_i || link_lost_i;
  assign par_err = decide && (b_q.kind == OPK_WRITE) && ((lane_bad0 != '0) || (lane_bad1 != '0));
  assign dom_fail = b_q.info.ordered && dom_failed_i[b_q.info.domain] && !tag_older(
      b_q.info.tag, dom_fail_tag_i[b_q.info.domain]
  );
  assign written = decide && (b_q.kind == OPK_WRITE) && !par_err && !dom_fail && !lost;
  assign send_rel = decide && !lost && (b_q.kind != OPK_SILENT);

  assign done_valid_o = decide;
  assign done_idx_o = b_q.trk;
  assign done_end_o = (b_q.kind != OPK_RETRY) || lost;

  always_comb begin
    line_end_o = '0;
    line_end_o.valid = decide && ((b_q.kind != OPK_RETRY) || lost);
    line_end_o.written = written;
    line_end_o.slot = b_q.info.slot;
    line_end_o.domain = b_q.info.domain;
    line_end_o.tag = b_q.info.tag;
    line_end_o.seq = issue_seq_q[b_q.info.domain];
  end

  assign fail_valid_o = line_end_o.valid && !written && b_q.info.ordered;
  assign fail_dom_o = b_q.info.domain;
  assign fail_tag_o = b_q.info.tag;
  assign par_fault_o = par_err;
  assign par_fault_idx_o = b_q.trk;

  // SEQUENCE NUMBERS
  // A write-line takes the next number of its domain when it leaves, so lines that end unwritten
  // leave no gap in what the home sees.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < NumDom; d++) begin
        issue_seq_q[d] <= '0;
      end
    end else if (written) begin
      issue_seq_q[b_q.info.domain] <= issue_seq_q[b_q.info.domain] + 1'b1;
    end
  end

  // OUT QUEUES
  ckb_flit_t rel_flit;
  logic rel_push_ready, dat_push_ready;
  logic [$bits(ckb_flit_t)+AddrBytes-1:0] rel_pop;
  logic [LineDatW-1:0] line_dat, dat_pop;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is tracked by the held counters instead
  logic [$clog2(RelDepth+1)-1:0] rel_count;
  logic [$clog2(DatLines+1)-1:0] dat_count;
  // verilator lint_on UNUSEDSIGNAL
  logic dat_pop_valid, dat_beat_q, dat_pop_line;

  always_comb begin
    rel_flit = '0;
    rel_flit.rel_class = 1'b1;
    rel_flit.addr = {b_q.info.laddr, {LineOffW{1'b0}}};
    if (written) begin
      rel_flit.op = OP_WR_LINE;
      rel_flit.ordered = b_q.info.ordered;
      rel_flit.txn = TxnW'(b_q.info.slot);
      rel_flit.mask = {row1_q[RowMaskLsb+:HalfBytes], row0_q[RowMaskLsb+:HalfBytes]};
      rel_flit.domain = b_q.info.domain;
      rel_flit.seq = issue_seq_q[b_q.info.domain];
    end else begin
      rel_flit.op  = OP_RELEASE;
      rel_flit.txn = TxnW'(b_q.trk);
    end
  end

  // data parity is the lane parity with the mask bit taken out
  assign line_dat = {
    b_q.info.slot,
    row1_q[RowParLsb+:HalfBytes] ^ row1_q[RowMaskLsb+:HalfBytes],
    row1_q[RowDataLsb+:HalfW],
    row0_q[RowParLsb+:HalfBytes] ^ row0_q[RowMaskLsb+:HalfBytes],
    row0_q[RowDataLsb+:HalfW]
  };

  ckb_fifo #(
      .Width($bits(ckb_flit_t) + AddrBytes),
      .Depth(RelDepth)
  ) u_rel_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_lost_i),
      .push_valid_i(send_rel),
      .push_ready_o(rel_push_ready),
      .push_data_i ({rel_flit, b_q.info.apar}),
      .pop_valid_o (rel_valid_o),
      .pop_ready_i (rel_ready_i),
      .pop_data_o  (rel_pop),
      .count_o     (rel_count)
  );

  assign rel_flit_o = rel_pop[AddrBytes+:$bits(ckb_flit_t)];
  assign rel_apar_o = rel_pop[AddrBytes-1:0];

  ckb_fifo #(
      .Width(LineDatW),
      .Depth(DatLines)
  ) u_dat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (link_lost_i),
      .push_valid_i(written),
      .push_ready_o(dat_push_ready),
      .push_data_i (line_dat),
      .pop_valid_o (dat_pop_valid),
      .pop_ready_i (dat_pop_line),
      .pop_data_o  (dat_pop),
      .count_o     (dat_count)
  );

  assign dat_pop_line = dato_valid_o && dato_ready_i && dat_beat_q;
  assign dato_valid_o = dat_pop_valid;
  assign dato_data_o  = dat_beat_q ? dat_pop[BeatW+:HalfW] : dat_pop[0+:HalfW];
  assign dato_par_o   = dat_beat_q ? dat_pop[BeatW+HalfW+:HalfBytes] : dat_pop[HalfW+:HalfBytes];

  always_comb begin
    dato_hdr_o = '0;
    dato_hdr_o.txn = TxnW'(dat_pop[2*BeatW+:WrSlotW]);
    dato_hdr_o.beat = dat_beat_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_beat_q <= 1'b0;
    end else if (link_lost_i) begin
      dat_beat_q <= 1'b0;
    end else if (dato_valid_o && dato_ready_i) begin
      dat_beat_q <= !dat_beat_q;
    end
  end

  // HELD CREDITS AND WRITE-ACK COUNT
  always_comb begin
    held_rel_d = held_rel_q;
    held_dat_d = held_dat_q;
    if (pick && pick_op.held_rel) begin
      held_rel_d = held_rel_d + 1'b1;
    end
    if (pick && pick_op.held_dat) begin
      held_dat_d = held_dat_d + HeldW'(2);
    end
    if (rel_valid_o && rel_ready_i) begin
      held_rel_d = held_rel_d - 1'b1;
    end
    if (dato_valid_o && dato_ready_i) begin
      held_dat_d = held_dat_d - 1'b1;
    end
    if (decide && b_q.held_rel && !send_rel) begin
      held_rel_d = held_rel_d - 1'b1;
    end
    if (decide && b_q.held_dat && !written) begin
      held_dat_d = held_dat_d - HeldW'(2);
    end
    if (link_lost_i) begin
      held_rel_d = '0;
      held_dat_d = '0;
    end
  end

  always_comb begin
    wack_out_d = wack_out_q;
    if (written) begin
      wack_out_d = wack_out_d + 1'b1;
    end
    if (wack_valid_i && (wack_out_q != '0)) begin
      wack_out_d = wack_out_d - 1'b1;
    end
    if (wack_clear_i) begin
      wack_out_d = '0;
    end
  end

  assign pipe_writes = 2'((a_q.valid && (a_q.kind == OPK_WRITE)) ? 1 : 0) +
      2'((b_q.valid && (b_q.kind == OPK_WRITE)) ? 1 : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_rel_q <= '0;
      held_dat_q <= '0;
      wack_out_q <= '0;
    end else begin
      held_rel_q <= held_rel_d;
      held_dat_q <= held_dat_d;
      wack_out_q <= wack_out_d;
    end
  end

  assign quiet_o = !a_q.valid && !b_q.valid && !rel_valid_o && !dat_pop_valid && (wack_out_q == '0);

  // OUTBOUND WRITES
  // Registered, so it lags a cycle. A write decided in one cycle is counted from the next one on,
  // first in the pipeline and then in its queue, so the flag never drops between the two.
  logic out_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q <= 1'b0;
    end else begin
      out_busy_q <= (pipe_writes != '0) || rel_valid_o || dat_pop_valid;
    end
  end

  assign out_busy_o = out_busy_q;

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  // a lost link empties both queues
  `CKB_ASSERT(a_rel_hold, (rel_valid_o && !rel_ready_i && !link_lost_i) |=> rel_valid_o)
  `CKB_ASSERT(a_rel_stable, (rel_valid_o && !rel_ready_i && !link_lost_i) |=> $stable
                            ({rel_flit_o, rel_apar_o}))
  `CKB_ASSERT(a_dato_hold, (dato_valid_o && !dato_ready_i && !link_lost_i) |=> dato_valid_o)
  `CKB_ASSERT(a_dato_stable, (dato_valid_o && !dato_ready_i && !link_lost_i) |=> $stable
                             ({dato_data_o, dato_par_o, dato_hdr_o}))
  `CKB_ASSERT(a_rel_room, send_rel |-> rel_push_ready)
  `CKB_ASSERT(a_dat_room, written |-> dat_push_ready)
  `CKB_ASSERT(a_wack_limit, written |-> (wack_out_q < 7'(MaxWackOutstanding)))
  `CKB_ASSERT(a_pick_spacing, pick |=> !pick)
  `CKB_ASSERT(a_pick_idx_range, pick |-> (pick_idx < TrkIdxW'(NumTrk)))
  `CKB_ASSERT(a_pick_in_turn, (pick && turn_any && !urgent_any) |-> turn_mask_q[pick_idx])
  // the failed-domain update of one decision lands before the next decision
  `CKB_ASSERT(a_decide_spacing, decide |=> !decide)
  `CKB_ASSERT(a_held_rel_range, held_rel_q <= HeldW'(RelDepth))
  `CKB_ASSERT(a_held_dat_range, held_dat_q <= HeldW'(2 * DatLines))
  `CKB_ASSERT(a_commit_in_chain, (pick && (pick_op.kind == OPK_WRITE)) |-> !hold_i[pick_idx])

  // verilator lint_on SYNCASYNCNET

endmodule
