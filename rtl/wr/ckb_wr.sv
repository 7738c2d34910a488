// Write engine: ordering tracker, line trackers, write buffer, commit, snoops and the write burst table.
module ckb_wr
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts = 1,
    parameter int unsigned NumTrk   = NumWrTrk
) (
    input logic clk_i,
    input logic rst_ni,

    // LINES FROM THE FRONT ENDS
    input  logic       wline_valid_i,
    output logic       wline_ready_o,
    input  ckb_wline_t wline_i,

    // B PER PORT
    output logic      [NumPorts-1:0] b_valid_o,
    input  logic      [NumPorts-1:0] b_ready_i,
    output logic      [  AxiIdW-1:0] b_id_o   [NumPorts],
    output ckb_resp_e                b_resp_o [NumPorts],

    // FABRIC
    output logic                         acq_valid_o,   // get-ownership
    input  logic                         acq_ready_i,
    output ckb_flit_t                    acq_flit_o,
    output logic         [AddrBytes-1:0] acq_apar_o,
    output logic                         rel_valid_o,   // write-line and release
    input  logic                         rel_ready_i,
    output ckb_flit_t                    rel_flit_o,
    output logic         [AddrBytes-1:0] rel_apar_o,
    output logic                         dato_valid_o,
    input  logic                         dato_ready_i,
    output ckb_dat_hdr_t                 dato_hdr_o,
    output logic         [    HalfW-1:0] dato_data_o,
    output logic         [HalfBytes-1:0] dato_par_o,
    // verilator lint_off UNUSEDSIGNAL
    // not used, because the fabric port checks credits where the flits leave
    input  logic         [     CrdW-1:0] rel_crd_i,     // free release-class credits
    input  logic         [     CrdW-1:0] dat_crd_i,     // free DAT out credits
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         rsp_valid_i,   // grant or write-ack, always taken
    input  ckb_flit_t                    rsp_flit_i,
    input  logic                         snp_valid_i,
    output logic                         snp_ready_o,
    input  ckb_flit_t                    snp_flit_i,
    output logic                         srsp_valid_o,
    input  logic                         srsp_ready_i,
    output ckb_flit_t                    srsp_flit_o,

    // CONFIGURATION AND CONTROL
    input ckb_dmode_e [NumPorts-1:0] dmode_i,
    input logic [3:0] weight_i[NumPorts],  // QoS weight of each port
    input logic [3:0] retry_max_i,
    input logic link_up_i,
    input logic flush_i,
    input logic flush_force_i,
    output logic flush_done_o,  // no busy tracker but parked, nothing owned or outstanding
    output logic [NumPorts-1:0] port_idle_o,  // no write burst slot busy
    output logic [NumPorts-1:0] trk_skip_o,  // an entry of the port left the intake without a tracker
    output logic [NumPorts-1:0] trk_free_o,  // a tracker of the port ended
    output logic [NumDom-1:0] dom_failed_o,
    input logic [NumDom-1:0] dom_fail_clr_i,

    // SAFETY
    input  logic             tick_i,
    input  logic       [7:0] timeout_limit_i,
    output ckb_fault_t [3:0] fault_o,
    input  ckb_inj_t         inj_i,
    output logic             inj_fire_o,
    output ckb_obs_t         obs_b_o,          // B handshake, txn is the burst slot
    output ckb_merge_obs_t   obs_merge_o       // a newer burst's line joined an older slot's tracker
);

  import ckb_wr_pkg::*;

  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned RowAddrW = TrkIdxW + 1;

  // LINK LOSS
  // Taken through two flops, so the loss reaches every tracker from a register.
  logic link_up_q, link_up_q2;
  logic link_lost;
  logic link_gone_q;  // from a loss until the link is up again

  // A line that reaches a tracker after the loss pulse must end as well, because no grant comes
  // back before the link does and the fabric can stay down for good.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q   <= 1'b0;
      link_up_q2  <= 1'b0;
      link_gone_q <= 1'b0;
    end else begin
      link_up_q  <= link_up_i;
      link_up_q2 <= link_up_q;
      if (link_lost) begin
        link_gone_q <= 1'b1;
      end else if (link_up_q) begin
        link_gone_q <= 1'b0;
      end
    end
  end

  assign link_lost = link_up_q2 && !link_up_q;

  // CONTROL INPUTS
  // Registered here, so their fan-out to every tracker starts at a flop.
  logic flush_q, flush_force_q;
  logic [3:0] retry_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      flush_force_q <= 1'b0;
      retry_max_q <= RetryMaxReset;
    end else begin
      flush_q <= flush_i;
      flush_force_q <= flush_force_i;
      retry_max_q <= retry_max_i;
    end
  end

  // RESPONSES
  logic rsp_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  ckb_flit_t rsp_flit_q;  // only op, err, txn, domain and seq are used
  // verilator lint_on UNUSEDSIGNAL
  logic grant_valid, wack_valid, rsp_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_flit_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
      if (rsp_valid_i) begin
        rsp_flit_q <= rsp_flit_i;
      end
    end
  end

  assign grant_valid = rsp_valid_q && (rsp_flit_q.op == OP_GRANT) &&
      (rsp_flit_q.txn < TxnW'(NumTrk));
  assign wack_valid = rsp_valid_q && (rsp_flit_q.op == OP_WR_ACK) &&
      (rsp_flit_q.txn < TxnW'(NumWrSlot));
  assign rsp_bad = rsp_valid_q && !grant_valid && !wack_valid;

  // ORDERING TRACKER
  logic [PortW-1:0] entry_port;
  logic [AxiIdW-1:0] entry_id;
  logic [DomW-1:0] entry_dom;
  logic entry_ordered;
  logic [SeqW-1:0] look_seq;
  logic look_tail_live;
  logic [TrkIdxW-1:0] look_tail;
  logic link_valid, link_ordered;
  logic [TrkIdxW-1:0] link_trk;
  logic [DomW-1:0] link_dom;
  logic pass_valid;
  logic [TrkIdxW-1:0] pass_trk;
  logic [NumTrk-1:0] head;
  logic [SeqW-1:0] dom_fail_tag[NumDom];
  logic [SeqW-1:0] alloc_fail_tag, commit_fail_tag;
  logic commit_fail_valid_q;
  logic [DomW-1:0] commit_fail_dom_q;
  logic [SeqW-1:0] commit_fail_tag_q;

  logic pick_valid, done_valid, done_end;
  logic [TrkIdxW-1:0] pick_idx, done_idx;
  logic alloc_fail_valid, commit_fail_valid;
  logic [DomW-1:0] alloc_fail_dom, commit_fail_dom;

  ckb_order_chain #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) u_chain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dmode_i         (dmode_i),
      .entry_port_i    (entry_port),
      .entry_id_i      (entry_id),
      .entry_dom_o     (entry_dom),
      .entry_ordered_o (entry_ordered),
      .look_dom_i      (entry_dom),
      .look_seq_o      (look_seq),
      .look_tail_live_o(look_tail_live),
      .look_tail_o     (look_tail),
      .link_valid_i    (link_valid),
      .link_trk_i      (link_trk),
      .link_dom_i      (link_dom),
      .link_ordered_i  (link_ordered),
      .pass_valid_i    (pass_valid),
      .pass_trk_i      (pass_trk),
      .head_o          (head),
      .fail_a_valid_i  (alloc_fail_valid),
      .fail_a_dom_i    (alloc_fail_dom),
      .fail_a_tag_i    (alloc_fail_tag),
      .fail_b_valid_i  (commit_fail_valid_q),
      .fail_b_dom_i    (commit_fail_dom_q),
      .fail_b_tag_i    (commit_fail_tag_q),
      .fail_clr_i      (dom_fail_clr_i),
      .failed_o        (dom_failed_o),
      .fail_tag_o      (dom_fail_tag)
  );

  // INTAKE
  ckb_trk_info_t info[NumTrk];
  logic [NumTrk-1:0] trk_busy, line_tail, mergeable, freed, hold, commit_ready;
  logic alloc_valid, alloc_wait;
  logic [TrkIdxW-1:0] alloc_idx, alloc_wait_idx;
  ckb_trk_info_t alloc_info;
  logic [NumTrk-1:0] alloc_onehot;
  logic [NumTrk-1:0] row_written[2];
  logic [NumTrk-1:0] row_blank[2];
  logic merge_start, merge_done;
  logic [TrkIdxW-1:0] merge_idx;
  logic [WrSlotW-1:0] merge_slot;
  ckb_slot_evt_t slot_evt;
  logic free_slot_valid;
  logic [WrSlotW-1:0] free_slot;
  logic [WrSlotW-1:0] cur_slot[NumPorts];
  logic buf_wr_en, alloc_rd_claim, alloc_rd_en;
  logic [RowAddrW-1:0] buf_wr_addr, alloc_rd_addr;
  logic [BufRowW-1:0] buf_wr_data, buf_rd_data;

  ckb_wr_alloc #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wline_valid_i    (wline_valid_i),
      .wline_ready_o    (wline_ready_o),
      .wline_i          (wline_i),
      .entry_port_o     (entry_port),
      .entry_id_o       (entry_id),
      .entry_dom_i      (entry_dom),
      .entry_ordered_i  (entry_ordered),
      .look_seq_i       (look_seq),
      .look_tail_live_i (look_tail_live),
      .look_tail_i      (look_tail),
      .link_valid_o     (link_valid),
      .link_trk_o       (link_trk),
      .link_dom_o       (link_dom),
      .link_ordered_o   (link_ordered),
      .fail_valid_o     (alloc_fail_valid),
      .fail_dom_o       (alloc_fail_dom),
      .fail_tag_o       (alloc_fail_tag),
      .dom_failed_i     (dom_failed_o),
      .info_i           (info),
      .busy_i           (trk_busy),
      .line_tail_i      (line_tail),
      .mergeable_i      (mergeable),
      .freed_i          (freed),
      .ready_i          (commit_ready),
      .alloc_valid_o    (alloc_valid),
      .alloc_idx_o      (alloc_idx),
      .alloc_info_o     (alloc_info),
      .alloc_wait_o     (alloc_wait),
      .alloc_wait_idx_o (alloc_wait_idx),
      .alloc_onehot_o   (alloc_onehot),
      .merge_start_o    (merge_start),
      .merge_idx_o      (merge_idx),
      .merge_slot_o     (merge_slot),
      .merge_done_o     (merge_done),
      .hold_o           (hold),
      .row_written_o    (row_written),
      .row_blank_o      (row_blank),
      .evt_o            (slot_evt),
      .free_slot_valid_i(free_slot_valid),
      .free_slot_i      (free_slot),
      .cur_slot_i       (cur_slot),
      .wr_en_o          (buf_wr_en),
      .wr_addr_o        (buf_wr_addr),
      .wr_data_o        (buf_wr_data),
      .rd_claim_o       (alloc_rd_claim),
      .rd_en_o          (alloc_rd_en),
      .rd_addr_o        (alloc_rd_addr),
      .rd_data_i        (buf_rd_data),
      .flush_i          (flush_q)
  );

  // TRACKER TABLE
  logic grant_unexpected;
  logic [NumTrk-1:0] snp_hit, snp_giveup;
  logic [NumTrk-1:0] rdy_write, rdy_rel, rdy_retry, rdy_silent, urgent;
  logic trk_quiet;
  logic trk_to_valid, trk_to_ack;
  logic [TrkIdxW-1:0] trk_to_idx;

  ckb_wr_trk #(
      .NumTrk(NumTrk)
  ) u_trk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_idx_i       (alloc_idx),
      .alloc_info_i      (alloc_info),
      .alloc_wait_i      (alloc_wait),
      .alloc_wait_idx_i  (alloc_wait_idx),
      .merge_start_i     (merge_start),
      .merge_idx_i       (merge_idx),
      .merge_slot_i      (merge_slot),
      .merge_done_i      (merge_done),
      .head_i            (head),
      .dom_failed_i      (dom_failed_o),
      .dom_fail_tag_i    (dom_fail_tag),
      .grant_valid_i     (grant_valid),
      .grant_idx_i       (TrkIdxW'(rsp_flit_q.txn)),
      .grant_err_i       (rsp_flit_q.err),
      .grant_unexpected_o(grant_unexpected),
      .snp_hit_i         (snp_hit),
      .snp_giveup_o      (snp_giveup),
      .pick_valid_i      (pick_valid),
      .pick_idx_i        (pick_idx),
      .done_valid_i      (done_valid),
      .done_idx_i        (done_idx),
      .done_end_i        (done_end),
      .rdy_write_o       (rdy_write),
      .rdy_rel_o         (rdy_rel),
      .rdy_retry_o       (rdy_retry),
      .rdy_silent_o      (rdy_silent),
      .urgent_o          (urgent),
      .info_o            (info),
      .busy_o            (trk_busy),
      .line_tail_o       (line_tail),
      .mergeable_o       (mergeable),
      .freed_o           (freed),
      .quiet_o           (trk_quiet),
      .acq_valid_o       (acq_valid_o),
      .acq_ready_i       (acq_ready_i),
      .acq_flit_o        (acq_flit_o),
      .acq_apar_o        (acq_apar_o),
      .retry_max_i       (retry_max_q),
      .flush_i           (flush_q),
      .flush_force_i     (flush_force_q),
      .link_lost_i       (link_lost),
      .link_gone_i       (link_gone_q),
      .tick_i            (tick_i),
      .timeout_limit_i   (timeout_limit_i),
      .to_valid_o        (trk_to_valid),
      .to_idx_o          (trk_to_idx),
      .to_ack_i          (trk_to_ack)
  );

  // SNOOPS
  ckb_wr_snoop #(
      .NumTrk(NumTrk)
  ) u_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snp_valid_i   (snp_valid_i),
      .snp_ready_o   (snp_ready_o),
      .snp_flit_i    (snp_flit_i),
      .srsp_valid_o  (srsp_valid_o),
      .srsp_ready_i  (srsp_ready_i),
      .srsp_flit_o   (srsp_flit_o),
      .info_i        (info),
      .busy_i        (trk_busy),
      .alloc_onehot_i(alloc_onehot),
      .hit_o         (snp_hit),
      .giveup_i      (snp_giveup),
      .link_lost_i   (link_lost)
  );

  // COMMIT
  logic commit_rd_en;
  logic [RowAddrW-1:0] commit_rd_addr;
  ckb_line_end_t line_end, line_end_q;
  logic par_fault;
  logic [TrkIdxW-1:0] par_fault_idx;
  logic wack_taken, wack_clear;
  logic commit_quiet;
  logic out_busy;

  ckb_wr_commit #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .weight_i       (weight_i),
      .rdy_write_i    (rdy_write),
      .rdy_rel_i      (rdy_rel),
      .rdy_retry_i    (rdy_retry),
      .rdy_silent_i   (rdy_silent),
      .urgent_i       (urgent),
      .hold_i         (hold),
      .ready_o        (commit_ready),
      .info_i         (info),
      .pick_valid_o   (pick_valid),
      .pick_idx_o     (pick_idx),
      .pass_valid_o   (pass_valid),
      .pass_trk_o     (pass_trk),
      .done_valid_o   (done_valid),
      .done_idx_o     (done_idx),
      .done_end_o     (done_end),
      .rd_claim_i     (alloc_rd_claim),
      .rd_en_o        (commit_rd_en),
      .rd_addr_o      (commit_rd_addr),
      .rd_data_i      (buf_rd_data),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_flit_o     (rel_flit_o),
      .rel_apar_o     (rel_apar_o),
      .dato_valid_o   (dato_valid_o),
      .dato_ready_i   (dato_ready_i),
      .dato_hdr_o     (dato_hdr_o),
      .dato_data_o    (dato_data_o),
      .dato_par_o     (dato_par_o),
      .line_end_o     (line_end),
      .fail_valid_o   (commit_fail_valid),
      .fail_dom_o     (commit_fail_dom),
      .fail_tag_o     (commit_fail_tag),
      .dom_failed_i   (dom_failed_o),
      .dom_fail_tag_i (dom_fail_tag),
      .par_fault_o    (par_fault),
      .par_fault_idx_o(par_fault_idx),
      .wack_valid_i   (wack_taken),
      .wack_clear_i   (wack_clear),
      .link_up_i      (link_up_q),
      .link_lost_i    (link_lost),
      .quiet_o        (commit_quiet),
      .out_busy_o     (out_busy)
  );

  // A line's outcome reaches the burst table and the failed domains a cycle later. The next
  // commit decision is two cycles away, so it still sees the failure.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_end_q <= '0;
      commit_fail_valid_q <= 1'b0;
      commit_fail_dom_q <= '0;
      commit_fail_tag_q <= '0;
    end else begin
      line_end_q <= line_end;
      commit_fail_valid_q <= commit_fail_valid;
      commit_fail_dom_q <= commit_fail_dom;
      commit_fail_tag_q <= commit_fail_tag;
    end
  end

  // WRITE BUFFER
  logic buf_rd_en, commit_rd_q;
  logic [RowAddrW-1:0] buf_rd_addr;
  logic [ BufRowW-1:0] buf_rd_raw;

  assign buf_rd_en   = commit_rd_en || alloc_rd_en;
  assign buf_rd_addr = alloc_rd_en ? alloc_rd_addr : commit_rd_addr;

  // ROWS NEVER WRITTEN
  // Such a row reads as an empty one, with no mask, no data and odd lane parity. A row whose two
  // flags disagree reads with every lane parity wrong, so the commit stage reports it.
  localparam logic [BufRowW-1:0] EmptyRow = {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}, {HalfW{1'b0}}};
  localparam logic [BufRowW-1:0] BadRow = '0;
  logic rd_written_q, rd_blank_q;
  logic [BufRowW-1:0] buf_rd_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_written_q <= 1'b0;
      rd_blank_q   <= 1'b1;
    end else if (buf_rd_en) begin
      rd_written_q <= row_written[buf_rd_addr[0]][buf_rd_addr[RowAddrW-1:1]];
      rd_blank_q   <= row_blank[buf_rd_addr[0]][buf_rd_addr[RowAddrW-1:1]];
    end
  end

  always_comb begin
    if (rd_written_q == rd_blank_q) begin
      buf_rd_row = BadRow;
    end else if (rd_written_q) begin
      buf_rd_row = buf_rd_raw;
    end else begin
      buf_rd_row = EmptyRow;
    end
  end

  ckb_ram_1r1w #(
      .Depth(2 * NumTrk),
      .Width(BufRowW)
  ) u_wbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (buf_wr_en),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(buf_wr_data),
      .rd_en_i  (buf_rd_en),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_raw)
  );

  // ERROR INJECTION
  // The flip lands on the first row read by the commit stage after arming, where the lane check
  // follows at once; merge reads are left alone because new bytes may overwrite the flipped lane.
  // It stays spent until the arm drops.
  logic inj_spent_q;
  logic inj_fire;
  logic [8:0] inj_bit;
  logic [BufRowW-1:0] inj_mask;

  assign inj_fire = commit_rd_q && inj_i.armed && (inj_i.point == INJ_WBUF) && !inj_spent_q;
  assign inj_bit = (inj_i.bit_idx >= 9'(BufRowW)) ? (inj_i.bit_idx - 9'(BufRowW)) : inj_i.bit_idx;
  assign inj_mask = inj_fire ? (BufRowW'(1) << inj_bit) : '0;
  assign buf_rd_data = buf_rd_row ^ inj_mask;
  assign inj_fire_o = inj_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_rd_q <= 1'b0;
      inj_spent_q <= 1'b0;
    end else begin
      commit_rd_q <= commit_rd_en;
      if (inj_fire) begin
        inj_spent_q <= 1'b1;
      end else if (!inj_i.armed) begin
        inj_spent_q <= 1'b0;
      end
    end
  end

  // BURST TABLE
  logic wack_unexpected;
  logic slot_to_valid, slot_to_ack;
  logic [WrSlotW-1:0] slot_to_idx;

  assign wack_clear = flush_force_q || link_lost;
  assign wack_taken = wack_valid;

  ckb_wr_btable #(
      .NumPorts(NumPorts)
  ) u_btable (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .evt_i            (slot_evt),
      .free_valid_o     (free_slot_valid),
      .free_slot_o      (free_slot),
      .cur_slot_o       (cur_slot),
      .line_end_i       (line_end_q),
      .wack_valid_i     (wack_valid),
      .wack_slot_i      (WrSlotW'(rsp_flit_q.txn)),
      .wack_dom_i       (rsp_flit_q.domain),
      .wack_seq_i       (rsp_flit_q.seq),
      .wack_err_i       (rsp_flit_q.err),
      .wack_unexpected_o(wack_unexpected),
      .force_i          (wack_clear),
      .out_busy_i       (out_busy),
      .b_valid_o        (b_valid_o),
      .b_ready_i        (b_ready_i),
      .b_id_o           (b_id_o),
      .b_resp_o         (b_resp_o),
      .obs_b_o          (obs_b_o),
      .port_idle_o      (port_idle_o),
      .tick_i           (tick_i),
      .timeout_limit_i  (timeout_limit_i),
      .to_valid_o       (slot_to_valid),
      .to_idx_o         (slot_to_idx),
      .to_ack_i         (slot_to_ack)
  );

  // FAULTS
  // A lost link is reported by the fabric port, which can tell a fall of the acknowledge from
  // the bridge's own drop of its request.
  assign trk_to_ack = trk_to_valid;
  assign slot_to_ack = slot_to_valid && !trk_to_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o <= '0;
      fault_o[0].valid <= par_fault;
      fault_o[0].code <= FC_WBUF_PAR;
      fault_o[0].index <= 8'(par_fault_idx);
      if (grant_valid && rsp_flit_q.err) begin
        fault_o[1].valid <= 1'b1;
        fault_o[1].code  <= FC_GRANT_ERR;
      end else if (wack_valid && rsp_flit_q.err) begin
        fault_o[1].valid <= 1'b1;
        fault_o[1].code  <= FC_WACK_ERR;
      end
      fault_o[1].index <= rsp_flit_q.txn;
      if (rsp_bad || grant_unexpected || wack_unexpected) begin
        fault_o[2].valid <= 1'b1;
        fault_o[2].code  <= FC_PROTO;
        fault_o[2].index <= rsp_flit_q.txn;
      end
      if (trk_to_valid) begin
        fault_o[3].valid <= 1'b1;
        fault_o[3].code  <= FC_TO_GRANT;
        fault_o[3].index <= 8'(trk_to_idx);
      end else if (slot_to_valid) begin
        fault_o[3].valid <= 1'b1;
        fault_o[3].code  <= FC_TO_WACK;
        fault_o[3].index <= 8'(slot_to_idx);
      end
    end
  end

  assign flush_done_o = trk_quiet && commit_quiet;

  // PORT TRACKER EVENTS
  // The port of a tracker is the top of its domain number when there are several ports.
  logic [PortW-1:0] free_port;

  assign free_port = (NumPorts > 1) ? info[done_idx].domain[DomW-1-:PortW] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_skip_o <= '0;
      trk_free_o <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        trk_skip_o[p] <= slot_evt.valid && !alloc_valid && (slot_evt.port == PortW'(p));
        trk_free_o[p] <= done_valid && done_end && (free_port == PortW'(p));
      end
    end
  end

  // MERGE EVENTS FOR THE WATCHDOG
  assign obs_merge_o = '{
          valid: slot_evt.valid && slot_evt.merge_old,
          trk: TrkW'(merge_idx),
          old_slot: slot_evt.old_slot,
          new_slot: slot_evt.slot
      };

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_KNOWN(a_wline_ready_known, wline_ready_o)
  `CKB_ASSERT_KNOWN(a_outputs_known, {acq_valid_o, rel_valid_o, dato_valid_o, srsp_valid_o,
                                      b_valid_o, snp_ready_o})
`ifndef SYNTHESIS
  // write-lines of a domain leave with consecutive sequence numbers
  logic [SeqW-1:0] sent_seq_q[NumDom];
  logic [NumDom-1:0] sent_seen_q;
  logic seq_backward;

  assign seq_backward = rel_valid_o && rel_ready_i && (rel_flit_o.op == OP_WR_LINE) &&
      rel_flit_o.ordered && sent_seen_q[rel_flit_o.domain] &&
      (rel_flit_o.seq != SeqW'(sent_seq_q[rel_flit_o.domain] + 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_seen_q <= '0;
      for (int unsigned d = 0; d < NumDom; d++) begin
        sent_seq_q[d] <= '0;
      end
    end else if (link_lost) begin
      sent_seen_q <= '0;
    end else if (rel_valid_o && rel_ready_i && (rel_flit_o.op == OP_WR_LINE)) begin
      sent_seen_q[rel_flit_o.domain] <= 1'b1;
      sent_seq_q[rel_flit_o.domain]  <= rel_flit_o.seq;
    end
  end

  `CKB_ASSERT(a_commit_in_chain_order, !seq_backward)
  `CKB_ASSERT(a_done_idx_range, done_valid |-> (done_idx < TrkIdxW'(NumTrk)))

  // write-lines awaiting their ack, counted at the pins
  logic [7:0] pin_wacks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_wacks_q <= '0;
    end else if (wack_clear) begin
      pin_wacks_q <= '0;
    end else begin
      pin_wacks_q <= pin_wacks_q + 8'(rel_valid_o && rel_ready_i && (rel_flit_o.op == OP_WR_LINE)) -
          8'(wack_valid && (pin_wacks_q != '0));
    end
  end

  `CKB_ASSERT(a_wack_limit_pins, pin_wacks_q <= 8'(MaxWackOutstanding))
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

