// Proof harness of the write engine at four trackers, with the front end and fabric as assumptions.
module ckb_wr_formal
  import ckb_pkg::*;
#(
    parameter int unsigned NumTrk   = 4,
    parameter int unsigned NumLines = 4,  // distinct line addresses
    parameter int unsigned NumIds   = 2,
    parameter int unsigned AckDepth = 4   // write-lines awaiting their ack at the fabric
) (
    input logic clk_i,

    input ckb_dmode_e                    dmode_i,
    input logic [3:0]                    retry_max_i,
    input logic [7:0]                    timeout_limit_i,
    input logic [DomW-1:0]               watch_dom_i,   // domain, slot and ID the checks follow
    input logic [WrSlotW-1:0]            watch_slot_i,
    input logic [PortW+AxiIdW-1:0]       watch_key_i,

    input logic                          wline_valid_i,
    input ckb_wline_kind_e               wline_kind_i,
    input logic                          wline_first_i,
    input logic                          wline_last_i,
    input ckb_resp_e                     wline_resp_i,
    input logic [$clog2(NumIds)-1:0]     wline_id_i,
    input logic [$clog2(NumLines)-1:0]   wline_line_i,
    input logic [LineBytes-1:0]          wline_mask_i,
    input logic [LineBytes-1:0]          wline_lpar_i,
    input logic                          b_ready_i,

    input logic      acq_ready_i,
    input logic      rel_ready_i,
    input logic      dato_ready_i,
    input logic [CrdW-1:0] rel_crd_i,
    input logic [CrdW-1:0] dat_crd_i,
    input logic                          rsp_valid_i,
    input logic                          rsp_grant_i,   // else a write-ack
    input logic [TxnW-1:0]               rsp_txn_i,
    input logic                          rsp_err_i,
    input logic [DomW-1:0]               rsp_domain_i,
    input logic [SeqW-1:0]               rsp_seq_i,
    input logic                          snp_valid_i,
    input logic [$clog2(NumLines)-1:0]   snp_line_i,
    input logic [TxnW-1:0]               snp_txn_i,
    input logic                          srsp_ready_i,

    input logic             link_up_i,
    input logic             flush_i,
    input logic             flush_force_i,
    input logic [NumDom-1:0] dom_fail_clr_i,
    input logic             tick_i
);

  localparam int unsigned TrkIdxW = $clog2(NumTrk);

  // Configuration and the followed domain, slot and ID hold from the first cycle on
  localparam int unsigned HeldW = $bits(ckb_dmode_e) + 4 + 8 + DomW + WrSlotW + PortW + AxiIdW;
  logic [HeldW-1:0] held, held_q;

  assign held = {dmode_i, retry_max_i, timeout_limit_i, watch_dom_i, watch_slot_i, watch_key_i};

  always_ff @(posedge clk_i) begin
    held_q <= held;
  end

  always_comb begin
    assume (held == held_q);
  end

  // RESET
  // Asserted in the first cycle only. The proof scripts simulate that cycle and start from the
  // state it leaves, so the reset logic folds away.
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // NARROW INPUTS
  // Line entries, responses and snoops are built from a few free fields, so everything else is
  // a constant that synthesis folds away before the proof.
  ckb_wline_t wline_i;
  ckb_flit_t rsp_flit_i, snp_flit_i;

  always_comb begin
    wline_i = '0;
    wline_i.kind = wline_kind_i;
    wline_i.first = wline_first_i;
    wline_i.last = wline_last_i;
    wline_i.resp = wline_resp_i;
    wline_i.id = AxiIdW'(wline_id_i);
    wline_i.laddr = LineAddrW'(wline_line_i);
    wline_i.mask = wline_mask_i;
    wline_i.lpar = wline_lpar_i;

    rsp_flit_i = '0;
    rsp_flit_i.op = rsp_grant_i ? OP_GRANT : OP_WR_ACK;
    rsp_flit_i.txn = rsp_txn_i;
    rsp_flit_i.err = rsp_err_i;
    rsp_flit_i.domain = rsp_domain_i;
    rsp_flit_i.seq = rsp_seq_i;

    snp_flit_i = '0;
    snp_flit_i.op = OP_SNP_INV;
    snp_flit_i.txn = snp_txn_i;
    snp_flit_i.addr = {LineAddrW'(snp_line_i), {LineOffW{1'b0}}};
  end

  // ENGINE
  logic wline_ready_o;
  logic [0:0] b_valid_o;
  logic [AxiIdW-1:0] b_id_o[1];
  ckb_resp_e b_resp_o[1];
  logic acq_valid_o, rel_valid_o, dato_valid_o, snp_ready_o, srsp_valid_o;
  ckb_flit_t acq_flit_o, rel_flit_o, srsp_flit_o;
  logic [AddrBytes-1:0] acq_apar_o, rel_apar_o;
  ckb_dat_hdr_t dato_hdr_o;
  logic [HalfW-1:0] dato_data_o;
  logic [HalfBytes-1:0] dato_par_o;
  logic flush_done_o, inj_fire_o;
  logic [0:0] port_idle_o, trk_skip_o, trk_free_o;
  logic [NumDom-1:0] dom_failed_o;
  ckb_fault_t [3:0] fault_o;
  ckb_obs_t obs_b_o;
  ckb_inj_t inj;

  assign inj = '0;

  ckb_wr #(
      .NumPorts(1),
      .NumTrk  (NumTrk)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wline_valid_i  (wline_valid_i),
      .wline_ready_o  (wline_ready_o),
      .wline_i        (wline_i),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_id_o         (b_id_o),
      .b_resp_o       (b_resp_o),
      .acq_valid_o    (acq_valid_o),
      .acq_ready_i    (acq_ready_i),
      .acq_flit_o     (acq_flit_o),
      .acq_apar_o     (acq_apar_o),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_flit_o     (rel_flit_o),
      .rel_apar_o     (rel_apar_o),
      .dato_valid_o   (dato_valid_o),
      .dato_ready_i   (dato_ready_i),
      .dato_hdr_o     (dato_hdr_o),
      .dato_data_o    (dato_data_o),
      .dato_par_o     (dato_par_o),
      .rel_crd_i      (rel_crd_i),
      .dat_crd_i      (dat_crd_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_flit_i     (rsp_flit_i),
      .snp_valid_i    (snp_valid_i),
      .snp_ready_o    (snp_ready_o),
      .snp_flit_i     (snp_flit_i),
      .srsp_valid_o   (srsp_valid_o),
      .srsp_ready_i   (srsp_ready_i),
      .srsp_flit_o    (srsp_flit_o),
      .dmode_i        (dmode_i),
      .retry_max_i    (retry_max_i),
      .link_up_i      (link_up_i),
      .flush_i        (flush_i),
      .flush_force_i  (flush_force_i),
      .flush_done_o   (flush_done_o),
      .port_idle_o    (port_idle_o),
      .trk_skip_o     (trk_skip_o),
      .trk_free_o     (trk_free_o),
      .dom_failed_o   (dom_failed_o),
      .dom_fail_clr_i (dom_fail_clr_i),
      .tick_i         (tick_i),
      .timeout_limit_i(timeout_limit_i),
      .fault_o        (fault_o),
      .inj_i          (inj),
      .inj_fire_o     (inj_fire_o),
      .obs_b_o        (obs_b_o)
  );

  // CONFIGURATION
  always_comb begin
    assume (dmode_i != 2'd3);
    assume (!flush_force_i || flush_i);
  end

  // The control unit lowers the flush only in the safe state, and never after a forced end, so
  // no write tracker is busy then
  logic flush_q;

  always_ff @(posedge clk_i) begin
    flush_q <= flush_i;
  end

  always_comb begin
    if (rst_ni && flush_q && !flush_i) begin
      assume (u_wr.trk_busy == '0);
    end
  end

  // LINE ENTRIES
  // One port, a few IDs and a few line addresses, so that lines and domains meet. Entries of a
  // burst come together and keep the burst's ID.
  logic in_burst_q;
  logic [AxiIdW-1:0] burst_id_q;
  logic wline_hold_q;
  logic [$bits(ckb_wline_t)-LineW-1:0] wline_q;  // every field but the data, which is zero

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      burst_id_q <= '0;
      wline_hold_q <= 1'b0;
    end else begin
      if (wline_valid_i && wline_ready_o) begin
        in_burst_q <= !wline_i.last;
        burst_id_q <= wline_i.id;
      end
      wline_hold_q <= wline_valid_i && !wline_ready_o;
      wline_q <= wline_i[$bits(ckb_wline_t)-1:LineW];
    end
  end

  always_comb begin
    if (wline_valid_i) begin
      assume (wline_i.kind != 2'd3);
      assume ((wline_i.kind != WL_WRITE) || (wline_i.mask != '0));
      assume (wline_i.first == !in_burst_q);
      assume (!in_burst_q || (wline_i.id == burst_id_q));
    end
    if (rst_ni && wline_hold_q) begin
      assume (wline_valid_i);
      assume (wline_i[$bits(ckb_wline_t)-1:LineW] == wline_q);
    end
  end

  // DOMAIN FAIL CLEARS
  // Software clears a failed domain only once its open bursts are answered. The harness asks
  // for more, an engine with no busy tracker, no entry in the intake and no burst half taken.
  always_comb begin
    if (rst_ni && ((u_wr.trk_busy != '0) || u_wr.u_alloc.e1_valid_q || u_wr.u_alloc.e2_valid_q ||
                   in_burst_q)) begin
      assume (dom_fail_clr_i == '0);
    end
  end

  // FABRIC SHADOW
  // Get-ownerships outstanding per tracker and write-lines awaiting their ack, in the order
  // sent. A lost link drops both, because the home then clears the bridge's state, and flits
  // shown in the two cycles after the link falls are discarded.
  logic link_up_q, link_up_q2, link_down;

  always_ff @(posedge clk_i) begin
    link_up_q  <= link_up_i;
    link_up_q2 <= link_up_q;
  end

  assign link_down = !link_up_i || !link_up_q || !link_up_q2;

  // A link that fell stays down for a while, as the four-phase bring-up takes that long. The
  // commit stage drops a line in flight only if the link is still down when it decides.
  localparam int unsigned LinkDownMin = 8;
  logic [3:0] down_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      down_count_q <= '0;
    end else if (!link_up_i && (down_count_q < 4'(LinkDownMin))) begin
      down_count_q <= down_count_q + 1'b1;
    end else if (link_up_i) begin
      down_count_q <= '0;
    end
  end

  always_comb begin
    if (rst_ni && !link_up_q && (down_count_q < 4'(LinkDownMin))) begin
      assume (!link_up_i);
    end
  end

  logic [NumTrk-1:0] acq_out_q;
  logic [WrSlotW-1:0] ack_slot_q[AckDepth];
  logic [DomW-1:0] ack_dom_q[AckDepth];
  logic [SeqW-1:0] ack_seq_q[AckDepth];
  logic [$clog2(AckDepth+1)-1:0] ack_count_q;
  logic acq_fire, grant_fire, wack_fire, wr_line_fire;

  assign acq_fire = acq_valid_o && acq_ready_i;
  assign grant_fire = rsp_valid_i && (rsp_flit_i.op == OP_GRANT);
  assign wack_fire = rsp_valid_i && (rsp_flit_i.op == OP_WR_ACK);
  assign wr_line_fire = rel_valid_o && rel_ready_i && (rel_flit_o.op == OP_WR_LINE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_down) begin
      acq_out_q   <= '0;
      ack_count_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (acq_fire && (acq_flit_o.txn == TxnW'(t))) begin
          acq_out_q[t] <= 1'b1;
        end else if (grant_fire && (rsp_flit_i.txn == TxnW'(t))) begin
          acq_out_q[t] <= 1'b0;
        end
      end
      if (wack_fire) begin
        for (int unsigned i = 0; i + 1 < AckDepth; i++) begin
          ack_slot_q[i] <= ack_slot_q[i+1];
          ack_dom_q[i]  <= ack_dom_q[i+1];
          ack_seq_q[i]  <= ack_seq_q[i+1];
        end
      end
      if (wr_line_fire) begin
        ack_slot_q[ack_count_q-(wack_fire?1:0)] <= WrSlotW'(rel_flit_o.txn);
        ack_dom_q[ack_count_q-(wack_fire?1:0)]  <= rel_flit_o.domain;
        ack_seq_q[ack_count_q-(wack_fire?1:0)]  <= rel_flit_o.seq;
      end
      ack_count_q <= ack_count_q + (wr_line_fire ? 1 : 0) - (wack_fire ? 1 : 0);
    end
  end

  // FABRIC RULES
  always_comb begin
    assume (rel_crd_i <= CrdW'(CrdMax));
    assume (dat_crd_i <= CrdW'(CrdMax));
    if (rsp_valid_i) begin
      assume (link_up_i);
    end
    if (grant_fire) begin
      assume (rsp_flit_i.txn < TxnW'(NumTrk));
      assume (acq_out_q[TrkIdxW'(rsp_flit_i.txn)]);
    end
    if (wack_fire) begin
      assume (ack_count_q != '0);
      assume (rsp_flit_i.txn == TxnW'(ack_slot_q[0]));
      assume (rsp_flit_i.domain == ack_dom_q[0]);
      assume (rsp_flit_i.seq == ack_seq_q[0]);
    end
    if (rel_valid_o && (rel_flit_o.op == OP_WR_LINE) && (ack_count_q == AckDepth)) begin
      assume (!rel_ready_i);
    end
  end

  // REACHABILITY
  // Each bounded proof is only as good as the states its depth reaches, so these covers run to
  // the same depth.
  c_two_ordered_writes: cover property (@(posedge clk_i)
      rst_ni && u_wr.u_props.g_dom[0].hit && u_wr.u_props.g_dom[0].seen_q);
  c_snoop_giveup: cover property (@(posedge clk_i) rst_ni && (u_wr.snp_giveup != '0));
  c_merge: cover property (@(posedge clk_i) rst_ni && u_wr.merge_start);
  c_second_request: cover property (@(posedge clk_i)
      rst_ni && u_wr.u_props.acq_fire && (u_wr.u_props.requests_q[u_wr.u_props.acq_trk] != '0));
  c_burst_answered: cover property (@(posedge clk_i)
      rst_ni && obs_b_o.valid && !obs_b_o.err && (WrSlotW'(obs_b_o.txn) == watch_slot_i));
  c_flush_done: cover property (@(posedge clk_i)
      rst_ni && flush_i && flush_done_o && (u_wr.u_props.live_q == '0) && u_wr.u_props.forced_q);

endmodule
