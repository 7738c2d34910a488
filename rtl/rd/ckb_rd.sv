// Read engine: read trackers, read-once issue, reorder buffer and R return in AXI order per ID.
module ckb_rd
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumTrk   = NumRdTrk
) (
    input logic clk_i,
    input logic rst_ni,

    // PIECES FROM THE FRONT ENDS
    input  logic       rline_valid_i,
    output logic       rline_ready_o,
    input  ckb_rline_t rline_i,

    // R PER PORT
    output logic      [ NumPorts-1:0] r_valid_o,
    input  logic      [ NumPorts-1:0] r_ready_i,
    output logic      [   AxiIdW-1:0] r_id_o   [NumPorts],
    output logic      [    HalfW-1:0] r_data_o [NumPorts],
    output logic      [HalfBytes-1:0] r_par_o  [NumPorts],
    output ckb_resp_e                 r_resp_o [NumPorts],
    output logic      [ NumPorts-1:0] r_last_o,
    output logic      [ NumPorts-1:0] r_upper_o,
    output logic      [ NumPorts-1:0] r_end_o,              // the beat ends its piece

    // FABRIC
    output logic                         acq_valid_o,   // read-once
    input  logic                         acq_ready_i,
    output ckb_flit_t                    acq_flit_o,
    output logic         [AddrBytes-1:0] acq_apar_o,
    input  logic                         dati_valid_i,  // always taken
    input  ckb_dat_hdr_t                 dati_hdr_i,
    input  logic         [    HalfW-1:0] dati_data_i,
    input  logic         [HalfBytes-1:0] dati_par_i,
    input  logic                         dati_perr_i,   // data parity error seen at ingress

    // CONTROL
    input  logic                flush_i,
    input  logic                flush_force_i,
    output logic                flush_done_o,
    output logic [NumPorts-1:0] port_idle_o,
    input  logic                link_up_i,

    // SAFETY
    input  logic             tick_i,
    input  logic       [7:0] timeout_limit_i,
    output ckb_fault_t [1:0] fault_o,
    input  ckb_inj_t         inj_i,
    output logic             inj_fire_o
);

  `include "ckb_assert.svh"

  localparam int unsigned IssueDepth = 4;
  localparam int unsigned OutDepth = 5;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned RowUsedW = HalfW + HalfBytes;
  localparam int unsigned RowBitW = 9;

  typedef struct packed {
    logic [TrkW-1:0]    trk;
    logic [AxiIdW-1:0]  id;
    ckb_resp_e          resp;
    logic               zero;
    logic               last;
    logic               piece_end;
    logic               upper;
    logic [RdSlotW-1:0] slot;
  } beat_info_t;

  typedef struct packed {
    logic [TrkW-1:0]      trk;
    logic [LineAddrW-1:0] laddr;
    logic [AddrBytes-1:0] apar;
  } issue_t;

  // CONTROL INPUTS
  // A lost link ends the trackers as a forced end does, and holds until reset. The home drops the
  // bridge's requests under H8, so a read-once still queued at the loss, or of a piece taken before
  // the flush starts, must never go out on the next link.
  logic flush_q;
  logic force_q;  // forced end or lost link
  logic link_up_q;
  logic lost_q, lost_d;

  assign lost_d = lost_q || (link_up_q && !link_up_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q   <= 1'b0;
      force_q   <= 1'b0;
      link_up_q <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      flush_q   <= flush_i;
      force_q   <= flush_force_i || lost_d;
      link_up_q <= link_up_i;
      lost_q    <= lost_d;
    end
  end

  // PIECE INGRESS
  logic       piece_valid;
  logic       piece_take;
  ckb_rline_t piece;

  // The input stays closed through reset and opens in the cycle after.
  logic       alive_q;
  logic       in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  ckb_skid #(
      .Width($bits(ckb_rline_t))
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rline_valid_i && alive_q),
      .in_ready_o (in_ready),
      .in_data_i  (rline_i),
      .out_valid_o(piece_valid),
      .out_ready_i(piece_take),
      .out_data_o (piece)
  );

  // The one-port build ignores the port field
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PortIdxW-1:0] piece_port_idx(input logic [PortW-1:0] port);
    return (NumPorts == 1) ? '0 : PortIdxW'(port);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign rline_ready_o = in_ready && alive_q;

  // The port and first bits of the piece drive the tracker table and the slot lookup, too many
  // loads for the flush mark, which decides the tracker pick. The mark reads a copy from a skid of
  // its own, with the port one-hot and the first bit inverted so that synthesis keeps the copies.
  logic [NumPorts-1:0] rline_port_hot;
  logic [NumPorts-1:0] piece_port_hot;
  logic                piece_cont;  // not the first piece of its burst

  always_comb begin
    rline_port_hot = '0;
    rline_port_hot[piece_port_idx(rline_i.port)] = 1'b1;
  end

  // Valid and ready are those of the main skid
  // verilator lint_off PINCONNECTEMPTY
  ckb_skid #(
      .Width(NumPorts + 1)
  ) u_in_mark (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rline_valid_i && alive_q),
      .in_ready_o (),
      .in_data_i  ({rline_port_hot, !rline_i.first}),
      .out_valid_o(),
      .out_ready_i(piece_take),
      .out_data_o ({piece_port_hot, piece_cont})
  );
  // verilator lint_on PINCONNECTEMPTY

  // FLUSH MARK
  // A piece taken from the start of a flush ends SLVERR without a read-once. The front end can
  // still deliver pieces of bursts taken before the flush after this engine has reported the flush
  // done, and the safe state must not reach the fabric. The rest of a burst so marked is marked
  // too, also when taken after resume, so that no OKAY beat follows data replaced by SLVERR.
  ckb_rline_t                taken;
  logic                      piece_flushed;
  logic       [NumPorts-1:0] burst_flushed_q;  // current burst of the port had a piece marked

  assign piece_flushed = flush_q || (piece_cont && ((burst_flushed_q & piece_port_hot) != '0));

  always_comb begin
    taken = piece;
    if (piece_flushed && !piece.err) begin
      taken.err  = 1'b1;
      taken.resp = AXI_RESP_SLVERR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_flushed_q <= '0;
    end else if (piece_take) begin
      burst_flushed_q[piece_port_idx(piece.port)] <= piece_flushed;
    end
  end

  // READ BURST SLOTS
  logic [NumRdSlot-1:0] slot_busy_q, slot_busy_d;
  logic [   PortW-1:0] slot_port_q     [NumRdSlot];
  logic [ RdSlotW-1:0] port_slot_q     [ NumPorts];
  logic                slot_free_any;
  logic [ RdSlotW-1:0] slot_free_idx;
  logic [ RdSlotW-1:0] piece_slot;
  logic [NumPorts-1:0] slot_release;
  logic [ RdSlotW-1:0] slot_release_idx[ NumPorts];
  logic [NumPorts-1:0] port_idle_q, port_idle_d;

  always_comb begin
    slot_free_any = 1'b0;
    slot_free_idx = '0;
    for (int s = NumRdSlot - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_free_any = 1'b1;
        slot_free_idx = RdSlotW'(s);
      end
    end
  end

  assign piece_slot = piece.first ? slot_free_idx : port_slot_q[piece_port_idx(piece.port)];

  always_comb begin
    slot_busy_d = slot_busy_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (slot_release[p]) begin
        slot_busy_d[slot_release_idx[p]] = 1'b0;
      end
    end
    if (piece_take && piece.first) begin
      slot_busy_d[slot_free_idx] = 1'b1;
    end
  end

  always_comb begin
    port_idle_d = '1;
    for (int unsigned s = 0; s < NumRdSlot; s++) begin
      if (slot_busy_q[s]) begin
        port_idle_d[piece_port_idx(slot_port_q[s])] = 1'b0;
      end
    end
    if (piece_valid) begin
      port_idle_d[piece_port_idx(piece.port)] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      port_idle_q <= '1;
      for (int unsigned s = 0; s < NumRdSlot; s++) begin
        slot_port_q[s] <= '0;
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        port_slot_q[p] <= '0;
      end
    end else begin
      slot_busy_q <= slot_busy_d;
      port_idle_q <= port_idle_d;
      if (piece_take && piece.first) begin
        slot_port_q[slot_free_idx] <= piece.port;
        port_slot_q[piece_port_idx(piece.port)] <= slot_free_idx;
      end
    end
  end

  assign port_idle_o = port_idle_q;

  // TRACKER ALLOCATION
  // Both outcomes of the error bit are prepared from the tracker state alone, and the bit, which
  // depends on the flush mark, selects one of them last.
  function automatic logic [NumTrk-1:0] lowest_set(input logic [NumTrk-1:0] value);
    logic [NumTrk-1:0] below;
    below = value << 1;
    for (int unsigned step = 1; step < NumTrk; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  logic [NumTrk-1:0] free_any;
  logic [NumTrk-1:0] free_read;
  logic [NumTrk-1:0] first_any;
  logic [NumTrk-1:0] first_read;
  logic              slot_ok;
  logic              take_err;
  logic              take_read;
  logic [NumTrk-1:0] trk_sel;
  logic [  TrkW-1:0] trk_idx;
  logic [  TrkW-1:0] read_trk_idx;
  logic              issue_push_ready;

  assign first_any = lowest_set(free_any);
  assign first_read = lowest_set(free_read);

  assign slot_ok = !piece.first || slot_free_any;
  assign take_err = piece_valid && slot_ok && (free_any != '0);
  assign take_read = piece_valid && slot_ok && (free_read != '0) && issue_push_ready;
  assign piece_take = taken.err ? take_err : take_read;
  assign trk_sel = taken.err ? (take_err ? first_any : '0) : (take_read ? first_read : '0);

  always_comb begin
    trk_idx = '0;
    read_trk_idx = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      trk_idx = trk_idx | ((taken.err ? first_any[t] : first_read[t]) ? TrkW'(t) : '0);
      read_trk_idx = read_trk_idx | (first_read[t] ? TrkW'(t) : '0);
    end
  end

  // READ-ONCE ISSUE
  issue_t issue_in;
  issue_t issue_out;
  logic   issue_valid;
  logic   issue_push;
  logic   issue_sent;

  assign issue_in.trk = read_trk_idx;  // only pieces without error are queued
  assign issue_in.laddr = piece.laddr;
  assign issue_in.apar = piece.apar;
  assign issue_push = piece_take && !taken.err && !force_q;

  // A forced end empties the queue, so read-onces not yet sent never reach the fabric.
  // Occupancy output unused
  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width($bits(issue_t)),
      .Depth(IssueDepth)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (force_q),
      .push_valid_i(issue_push),
      .push_ready_o(issue_push_ready),
      .push_data_i (issue_in),
      .pop_valid_o (issue_valid),
      .pop_ready_i (issue_sent),
      .pop_data_o  (issue_out),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign acq_valid_o = issue_valid && !force_q;
  assign issue_sent  = acq_valid_o && acq_ready_i;
  assign acq_apar_o  = issue_out.apar;

  always_comb begin
    acq_flit_o = '0;
    acq_flit_o.op = OP_RD_ONCE;
    acq_flit_o.txn = TxnW'(issue_out.trk);
    acq_flit_o.addr = {issue_out.laddr, {LineOffW{1'b0}}};
  end

  // DATA IN
  logic                         dat_valid_q;
  ckb_dat_hdr_t                 dat_hdr_q;
  logic         [    HalfW-1:0] dat_data_q;
  logic         [HalfBytes-1:0] dat_par_q;
  logic                         dat_perr_q;
  logic         [   NumTrk-1:0] dat_trk_q;
  logic                         dat_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q <= 1'b0;
    end else begin
      dat_valid_q <= dati_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dati_valid_i) begin
      dat_hdr_q  <= dati_hdr_i;
      dat_data_q <= dati_data_i;
      dat_par_q  <= dati_par_i;
      dat_perr_q <= dati_perr_i;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        dat_trk_q[t] <= (dati_hdr_i.txn == TxnW'(t));
      end
    end
  end

  // TRACKERS
  logic       [  NumTrk-1:0] cand     [NumPorts];
  logic       [  NumTrk-1:0] sel      [NumPorts];
  logic       [NumPorts-1:0] done;
  logic       [    TrkW-1:0] done_trk [NumPorts];
  ckb_rline_t                trk_piece[  NumTrk];
  logic       [ RdSlotW-1:0] trk_slot [  NumTrk];
  logic       [  NumTrk-1:0] trk_zero;
  ckb_resp_e                 trk_resp [  NumTrk];
  logic                      waiting;

  ckb_rd_trk #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) u_trk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (piece_take),
      .alloc_sel_i    (trk_sel),
      .alloc_trk_i    (trk_idx),
      .alloc_piece_i  (taken),
      .alloc_slot_i   (piece_slot),
      .free_any_o     (free_any),
      .free_read_o    (free_read),
      .issued_i       (issue_sent),
      .issued_trk_i   (issue_out.trk),
      .dat_valid_i    (dat_valid_q),
      .dat_trk_i      (dat_trk_q),
      .dat_hdr_i      (dat_hdr_q),
      .dat_perr_i     (dat_perr_q),
      .dat_write_o    (dat_write),
      .cand_o         (cand),
      .sel_i          (sel),
      .done_i         (done),
      .done_trk_i     (done_trk),
      .piece_o        (trk_piece),
      .slot_o         (trk_slot),
      .zero_o         (trk_zero),
      .resp_o         (trk_resp),
      .force_i        (force_q),
      .waiting_o      (waiting),
      .tick_i         (tick_i),
      .timeout_limit_i(timeout_limit_i),
      .fault_o        (fault_o[1])
  );

  // BEAT GENERATORS
  logic       [NumPorts-1:0] beat_valid;
  logic       [NumPorts-1:0] beat_read;
  logic       [NumPorts-1:0] beat_issue;
  logic       [BufAddrW-1:0] beat_row   [NumPorts];
  beat_info_t                beat_info  [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_gen
    ckb_rd_gen #(
        .NumTrk(NumTrk)
    ) u_gen (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cand_i      (cand[p]),
        .sel_o       (sel[p]),
        .piece_i     (trk_piece),
        .slot_i      (trk_slot),
        .zero_i      (trk_zero),
        .resp_i      (trk_resp),
        .beat_valid_o(beat_valid[p]),
        .beat_read_o (beat_read[p]),
        .beat_issue_i(beat_issue[p]),
        .beat_trk_o  (beat_info[p].trk),
        .beat_row_o  (beat_row[p]),
        .beat_upper_o(beat_info[p].upper),
        .beat_last_o (beat_info[p].last),
        .beat_end_o  (beat_info[p].piece_end),
        .beat_id_o   (beat_info[p].id),
        .beat_resp_o (beat_info[p].resp),
        .beat_zero_o (beat_info[p].zero),
        .beat_slot_o (beat_info[p].slot),
        .done_o      (done[p]),
        .done_trk_o  (done_trk[p])
    );
  end

  // READ PORT ARBITRATION
  // Only a beat that moves to a new row takes the read port, so one read serves every beat of a row.
  logic [NumPorts-1:0] credit;
  logic [NumPorts-1:0] beat_ok;
  logic [NumPorts-1:0] read_req;
  logic [NumPorts-1:0] read_gnt;
  logic [PortIdxW-1:0] read_port;
  logic                read_any;

  for (genvar p = 0; p < NumPorts; p++) begin : g_req
    assign beat_ok[p] = beat_valid[p] && credit[p];
    assign read_req[p] = beat_ok[p] && beat_read[p];
    assign beat_issue[p] = beat_ok[p] && (!beat_read[p] || read_gnt[p]);
  end

  if (NumPorts > 1) begin : g_port_arb
    ckb_rr_arb #(
        .N(NumPorts)
    ) u_port_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (read_req),
        .advance_i  (read_any),
        .gnt_o      (read_gnt),
        .gnt_idx_o  (read_port),
        .gnt_valid_o(read_any)
    );
  end else begin : g_one_port
    assign read_gnt  = read_req;
    assign read_port = '0;
    assign read_any  = read_req[0];
  end

  // ERROR INJECTION
  logic               inj_used_q;
  logic               inj_take;
  logic               inj_fire_q;
  logic [RowBitW-1:0] inj_bit_q;

  // A flip waits for a row whose check is on, because rows already marked SLVERR are not checked.
  assign inj_take = inj_i.armed && (inj_i.point == INJ_ROB) && !inj_used_q && read_any &&
      (beat_info[read_port].resp == AXI_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_fire_q <= 1'b0;
      inj_bit_q  <= '0;
    end else begin
      inj_used_q <= inj_i.armed && (inj_used_q || inj_take);
      inj_fire_q <= inj_take;
      if (inj_take) begin
        inj_bit_q <= inj_i.bit_idx;
      end
    end
  end

  assign inj_fire_o = inj_fire_q;

  // REORDER BUFFER
  logic [BufRowW-1:0] rob_wr_data;
  // Row bits above the parity are spare
  // verilator lint_off UNUSEDSIGNAL
  logic [BufRowW-1:0] rob_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  assign rob_wr_data = {{(BufRowW - RowUsedW) {1'b0}}, dat_par_q, dat_data_q};

  ckb_ram_1r1w #(
      .Depth(BufRows),
      .Width(BufRowW)
  ) u_rob (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (dat_write),
      .wr_addr_i({dat_hdr_q.txn[TrkW-1:0], dat_hdr_q.beat}),
      .wr_data_i(rob_wr_data),
      .rd_en_i  (read_any),
      .rd_addr_i(beat_row[read_port]),
      .rd_data_o(rob_rd_data)
  );

  // OUTPUT STAGES
  logic [NumPorts-1:0] rob_bad;
  logic [    TrkW-1:0] rob_bad_trk[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    ckb_rd_out #(
        .Depth(OutDepth)
    ) u_out (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .credit_o      (credit[p]),
        .issue_i       (beat_issue[p]),
        .read_i        (read_gnt[p]),
        .flip_i        (inj_take && read_gnt[p]),
        .flip_bit_i    (inj_bit_q),
        .trk_i         (beat_info[p].trk),
        .id_i          (beat_info[p].id),
        .resp_i        (beat_info[p].resp),
        .zero_i        (beat_info[p].zero),
        .last_i        (beat_info[p].last),
        .end_i         (beat_info[p].piece_end),
        .upper_i       (beat_info[p].upper),
        .slot_i        (beat_info[p].slot),
        .row_i         (rob_rd_data[RowUsedW-1:0]),
        .r_valid_o     (r_valid_o[p]),
        .r_ready_i     (r_ready_i[p]),
        .r_id_o        (r_id_o[p]),
        .r_data_o      (r_data_o[p]),
        .r_par_o       (r_par_o[p]),
        .r_resp_o      (r_resp_o[p]),
        .r_last_o      (r_last_o[p]),
        .r_upper_o     (r_upper_o[p]),
        .r_end_o       (r_end_o[p]),
        .release_o     (slot_release[p]),
        .release_slot_o(slot_release_idx[p]),
        .bad_o         (rob_bad[p]),
        .bad_trk_o     (rob_bad_trk[p])
    );
  end

  // REORDER BUFFER FAULTS
  // Two ports can meet a bad row in one cycle only after an upset in both rows; the lower port is
  // reported and the other beat still carries SLVERR.
  ckb_fault_t rob_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_fault_q <= '0;
    end else begin
      rob_fault_q <= '0;
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (rob_bad[p]) begin
          rob_fault_q.valid <= 1'b1;
          rob_fault_q.code  <= FC_ROB_PAR;
          rob_fault_q.index <= 8'(rob_bad_trk[p]);
        end
      end
    end
  end

  assign fault_o[0] = rob_fault_q;

  // FLUSH STATUS
  // Pieces that wait for a tracker do not hold the flush open. They will end SLVERR without
  // fabric traffic, and a tracker may stay busy for as long as the master holds RREADY low.
  logic flush_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= flush_q && !waiting;
    end
  end

  assign flush_done_o = flush_done_q;

  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_HANDSHAKE(a_rline, rline_valid_i, rline_ready_o, rline_i)
  `CKB_ASSERT(a_acq_hold, (acq_valid_o && !acq_ready_i) |=> acq_valid_o || force_q)
  `CKB_ASSERT(a_acq_stable, (acq_valid_o && !acq_ready_i) |=> $stable(acq_flit_o) || force_q)
  `CKB_ASSERT(a_slot_first, piece_take && piece.first |-> !slot_busy_q[slot_free_idx])
  `CKB_ASSERT(a_mark_copy, piece_valid |-> (piece_cont == !piece.first) &&
              (piece_port_hot == (NumPorts'(1) << piece_port_idx(piece.port))))
  `CKB_ASSERT(a_slot_open, piece_take && !piece.first |-> slot_busy_q[piece_slot])
  `CKB_ASSERT(a_no_issue_in_flush, flush_q |-> !issue_push)
  `CKB_ASSERT(a_mark_from_flush,
              ((burst_flushed_q & ~$past(burst_flushed_q)) != '0) |-> $past(flush_q))
  `CKB_ASSERT(a_read_port_in_range, read_any |-> (32'(read_port) < NumPorts))
  `CKB_ASSERT_KNOWN(a_out_known, {r_valid_o, acq_valid_o, fault_o[0].valid, fault_o[1].valid})
  `CKB_COVER(c_row_reuse, beat_issue[0] && !beat_read[0] && !beat_info[0].zero)
  `CKB_COVER(c_read_contention, $countones(read_req) > 1)
  `CKB_COVER(c_inject, inj_take)
  `CKB_COVER(c_mark_after_resume, piece_take && !flush_q && piece_flushed && !piece.err)
  // verilator lint_on SYNCASYNCNET

endmodule
