// Snoop filter: banked single-port directory RAM, five-stage lookup and update pipeline, walks.
module ckb_hn_sf
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter int unsigned NumAgents = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           req_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_sf_req_t req_i,        // returned above NumAgents unused
    // verilator lint_on UNUSEDSIGNAL
    output logic           req_ready_o,
    output logic           rsp_valid_o,
    output ckb_hn_sf_rsp_t rsp_o,

    input ckb_hn_way_hold_t [NumReqTrk-1:0] way_hold_i,

    input  logic [NumAgents-1:0] down_i,
    output logic [NumAgents-1:0] walk_done_o,
    output logic                 init_done_o,

    output ckb_hn_fault_t fault_o,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_inj_t   inj_i,         // agent unused
    // verilator lint_on UNUSEDSIGNAL
    output logic          inj_fire_o,
    output logic          evict_event_o
);

  localparam int unsigned EntW = 1 + TagW + NumAgents + 1 + AgentW;
  localparam int unsigned EntBytes = (EntW + 7) / 8;
  localparam int unsigned SlotW = EntW + EntBytes;
  localparam int unsigned RowW = NumWays * SlotW;
  localparam int unsigned RowsPerBank = NumSets / NumBanks;
  localparam int unsigned InjW = 9;

  // One operation in the pipeline
  typedef struct packed {
    logic walk;
    logic init;
    logic [NumAgents-1:0] fin;  // walk: agents whose walk ends here
    logic [SetW-1:0] set;
    ckb_hn_sf_req_t req;
  } sop_t;

  // PIPELINE REGISTERS
  logic s1_valid_q;
  sop_t s1_q;
  logic s2_valid_q;
  sop_t s2_q;
  logic [NumWays-1:0] s2_busy_q;
  logic s3_valid_q;
  sop_t s3_q;
  logic [NumWays-1:0] s3_busy_q;
  logic [NumAgents-1:0] s3_mask_q;
  logic [NumWays-1:0][EntW-1:0] s3_ents_q;
  logic s3_par_err_q;
  logic [NumWays-1:0] s3_hit_vec_q;
  logic s3_hit_q;
  logic [WayW-1:0] s3_sel_way_q;
  logic [EntW-1:0] s3_sel_q;
  logic s3_free_any_q;
  logic [WayW-1:0] s3_free_way_q;
  logic s3_idle_any_q;
  logic [WayW-1:0] s3_victim_way_q;
  logic [EntW-1:0] s3_victim_q;
  logic s4_valid_q;
  logic s4_walk_q;
  logic s4_last_init_q;
  logic [NumAgents-1:0] s4_fin_q;
  logic s4_we_q;
  logic [SetW-1:0] s4_set_q;
  logic [RowW-1:0] s4_wdata_q;
  ckb_hn_sf_rsp_t s4_rsp_q;
  ckb_hn_fault_t fault_q;
  logic evict_q;
  logic [WayW-1:0] rot_q;

  // WALKS
  logic walk_want;
  logic walk_force;
  logic walk_reserve;
  logic walk_init;
  logic [SetW-1:0] walk_set;
  logic [NumAgents-1:0] walk_fin;
  logic [NumAgents-1:0] in_walk;
  logic walk_take;
  logic init_done;

  ckb_hn_sf_walk #(
      .NumAgents(NumAgents)
  ) u_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .down_i     (down_i),
      .issue_i    (walk_take),
      .fin_done_i (s4_valid_q && s4_walk_q ? s4_fin_q : '0),
      .init_end_i (s4_valid_q && s4_last_init_q),
      .want_o     (walk_want),
      .force_o    (walk_force),
      .reserve_o  (walk_reserve),
      .init_o     (walk_init),
      .set_o      (walk_set),
      .fin_o      (walk_fin),
      .in_walk_o  (in_walk),
      .walk_done_o(walk_done_o),
      .init_done_o(init_done)
  );

  assign init_done_o = init_done;

  // S0: PICK
  // An operation waits while any operation of its set is in S1 to S3. One in S4 writes the set in
  // this cycle, before the read in S1, and its held way is on way_hold_i when S1 looks.
  logic s1_stall;
  logic req_in_flight;
  logic req_set_busy;
  logic walk_set_busy;
  logic req_take;
  logic [SetW-1:0] req_set;

  assign req_set = req_i.laddr[SetW-1:0];
  assign req_in_flight = (s1_valid_q && (s1_q.set == req_set)) ||
      (s2_valid_q && (s2_q.set == req_set)) || (s3_valid_q && (s3_q.set == req_set));
  assign req_set_busy = req_in_flight || (walk_reserve && (req_set == walk_set));
  assign walk_set_busy = (s1_valid_q && (s1_q.set == walk_set)) ||
      (s2_valid_q && (s2_q.set == walk_set)) || (s3_valid_q && (s3_q.set == walk_set));

  // No hold rule applies to an offer here. The table keeps an offer until it is taken.
  assign req_ready_o = init_done && !s1_stall && !walk_force && !req_set_busy;
  assign req_take = req_valid_i && req_ready_o;
  assign walk_take = walk_want && !s1_stall && !walk_set_busy && !req_take;

  // S1: READ AND BUSY WAYS
  // S1 holds its read for a cycle in which S4 writes the same bank. S4's write enable is a
  // register, so only real writes stall.
  logic same_bank;

  assign same_bank = (s1_q.set[BankW-1:0] == s4_set_q[BankW-1:0]);
  assign s1_stall  = s1_valid_q && !s1_q.init && s4_we_q && same_bank;

  logic [NumWays-1:0] s1_busy;
  logic s1_final;

  assign s1_final = !s1_q.walk && (s1_q.req.op == SF_FINAL);

  // The holder's own way does not count against its SF_FINAL
  always_comb begin
    s1_busy = '0;
    for (int unsigned t = 0; t < NumReqTrk; t++) begin
      if (way_hold_i[t].valid && (way_hold_i[t].set == s1_q.set) &&
          !(s1_final && (s1_q.req.trk == HnTrkW'(t)))) begin
        s1_busy[way_hold_i[t].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
    end else if (!s1_stall) begin
      s1_valid_q <= req_take || walk_take;
      if (req_take) begin
        s1_q     <= '0;
        s1_q.set <= req_set;
        s1_q.req <= req_i;
      end else if (walk_take) begin
        s1_q      <= '0;
        s1_q.walk <= 1'b1;
        s1_q.init <= walk_init;
        s1_q.fin  <= walk_init ? '0 : walk_fin;
        s1_q.set  <= walk_set;
      end
    end
  end

  // BANKS
  logic [NumBanks-1:0][RowW-1:0] bank_rd_data;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic rd;
    logic wr;

    assign rd = s1_valid_q && !s1_q.init && !s1_stall && (s1_q.set[BankW-1:0] == BankW'(b));
    assign wr = s4_we_q && (s4_set_q[BankW-1:0] == BankW'(b));

    ckb_ram_1rw #(
        .Depth(RowsPerBank),
        .Width(RowW)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (rd || wr),
        .we_i     (wr),
        .addr_i   (wr ? s4_set_q[SetW-1:BankW] : s1_q.set[SetW-1:BankW]),
        .wr_data_i(s4_wdata_q),
        .rd_data_o(bank_rd_data[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q       <= '0;
      s2_busy_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_stall;
      s2_q       <= s1_q;
      s2_busy_q  <= s1_busy;
    end
  end

  // INJECTION
  // The arm and the bit index are taken a cycle early, so the flip stays off the row's path. The
  // fire clears the early arm, so an injection fires once. An index past the row flips nothing.
  logic inj_sf_q;
  logic [InjW-1:0] inj_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_sf_q  <= 1'b0;
      inj_bit_q <= '0;
    end else begin
      inj_sf_q  <= inj_i.armed && (inj_i.point == HINJ_SF) && !inj_fire_o;
      inj_bit_q <= inj_i.bit_idx;
    end
  end

  // S2: CHECK AND COMPARE
  logic s2_read;
  logic inj_fire;
  logic [RowW-1:0] s2_row;
  logic [NumAgents-1:0] s2_mask;
  logic s2_by_way;

  assign s2_read = s2_valid_q && !s2_q.init;
  assign inj_fire = s2_read && inj_sf_q;
  assign s2_row = bank_rd_data[s2_q.set[BankW-1:0]] ^ (inj_fire ? (RowW'(1) << inj_bit_q) : '0);
  assign s2_mask = down_i | in_walk;
  assign s2_by_way = (s2_q.req.op == SF_FINAL) || (s2_q.req.op == SF_EVICT);
  assign inj_fire_o = inj_fire;

  logic [NumWays-1:0][EntW-1:0] s2_ents;
  logic s2_par_err;
  logic [NumWays-1:0] s2_hit_vec;
  logic s2_hit;
  logic [WayW-1:0] s2_sel_way;
  logic [EntW-1:0] s2_sel;
  logic s2_free_any;
  logic [WayW-1:0] s2_free_way;
  logic s2_idle_any;
  logic [WayW-1:0] s2_victim_way;
  logic [EntW-1:0] s2_victim;

  ckb_hn_sf_lookup #(
      .NumAgents(NumAgents)
  ) u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_i     (s2_read),
      .row_i       (s2_row),
      .by_way_i    (s2_by_way),
      .tag_i       (s2_q.req.laddr[LineAddrW-1:SetW]),
      .way_i       (s2_q.req.way),
      .busy_i      (s2_busy_q),
      .mask_i      (s2_mask),
      .rot_i       (rot_q),
      .ents_o      (s2_ents),
      .par_err_o   (s2_par_err),
      .hit_vec_o   (s2_hit_vec),
      .hit_o       (s2_hit),
      .sel_way_o   (s2_sel_way),
      .sel_o       (s2_sel),
      .free_any_o  (s2_free_any),
      .free_way_o  (s2_free_way),
      .idle_any_o  (s2_idle_any),
      .victim_way_o(s2_victim_way),
      .victim_o    (s2_victim)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q      <= 1'b0;
      s3_q            <= '0;
      s3_busy_q       <= '0;
      s3_mask_q       <= '0;
      s3_ents_q       <= '0;
      s3_par_err_q    <= 1'b0;
      s3_hit_vec_q    <= '0;
      s3_hit_q        <= 1'b0;
      s3_sel_way_q    <= '0;
      s3_sel_q        <= '0;
      s3_free_any_q   <= 1'b0;
      s3_free_way_q   <= '0;
      s3_idle_any_q   <= 1'b0;
      s3_victim_way_q <= '0;
      s3_victim_q     <= '0;
    end else begin
      s3_valid_q      <= s2_valid_q;
      s3_q            <= s2_q;
      s3_busy_q       <= s2_busy_q;
      s3_mask_q       <= s2_mask;
      s3_ents_q       <= s2_ents;
      s3_par_err_q    <= s2_valid_q && s2_par_err;
      s3_hit_vec_q    <= s2_hit_vec;
      s3_hit_q        <= s2_hit;
      s3_sel_way_q    <= s2_sel_way;
      s3_sel_q        <= s2_sel;
      s3_free_any_q   <= s2_free_any;
      s3_free_way_q   <= s2_free_way;
      s3_idle_any_q   <= s2_idle_any;
      s3_victim_way_q <= s2_victim_way;
      s3_victim_q     <= s2_victim;
    end
  end

  // S3: DECIDE AND BUILD THE ROW
  logic s3_we;
  logic [RowW-1:0] s3_wdata;
  ckb_hn_sf_rsp_t s3_rsp;
  logic s3_victim_taken;

  ckb_hn_sf_update #(
      .NumAgents(NumAgents)
  ) u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_i        (s3_q.walk),
      .init_i        (s3_q.init),
      .req_i         (s3_q.req),
      .set_i         (s3_q.set),
      .ents_i        (s3_ents_q),
      .par_err_i     (s3_par_err_q),
      .hit_vec_i     (s3_hit_vec_q),
      .hit_i         (s3_hit_q),
      .sel_way_i     (s3_sel_way_q),
      .sel_i         (s3_sel_q),
      .free_any_i    (s3_free_any_q),
      .free_way_i    (s3_free_way_q),
      .idle_any_i    (s3_idle_any_q),
      .victim_way_i  (s3_victim_way_q),
      .victim_i      (s3_victim_q),
      .busy_i        (s3_busy_q),
      .mask_i        (s3_mask_q),
      .we_o          (s3_we),
      .wdata_o       (s3_wdata),
      .rsp_o         (s3_rsp),
      .victim_taken_o(s3_victim_taken)
  );

  // S4: WRITE BACK AND RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q     <= 1'b0;
      s4_walk_q      <= 1'b0;
      s4_last_init_q <= 1'b0;
      s4_fin_q       <= '0;
      s4_we_q        <= 1'b0;
      s4_set_q       <= '0;
      s4_wdata_q     <= '0;
      s4_rsp_q       <= '0;
      fault_q        <= '0;
      evict_q        <= 1'b0;
      rot_q          <= '0;
    end else begin
      s4_valid_q     <= s3_valid_q;
      s4_walk_q      <= s3_q.walk;
      s4_last_init_q <= s3_q.init && (s3_q.set == SetW'(NumSets - 1));
      s4_fin_q       <= s3_q.fin;
      s4_we_q        <= s3_valid_q && s3_we;
      s4_set_q       <= s3_q.set;
      s4_wdata_q     <= s3_wdata;
      s4_rsp_q       <= s3_rsp;
      fault_q        <= '0;
      if (s3_valid_q && s3_par_err_q) begin
        fault_q.valid <= 1'b1;
        fault_q.code  <= HFC_SF_PAR;
        fault_q.index <= s3_q.set[7:0];
      end
      evict_q <= s3_valid_q && s3_victim_taken;
      if (s3_valid_q && s3_victim_taken) begin
        rot_q <= s3_victim_way_q + 1'b1;
      end
    end
  end

  assign rsp_valid_o = s4_valid_q && !s4_walk_q;
  assign rsp_o = s4_rsp_q;
  assign fault_o = fault_q;
  assign evict_event_o = evict_q;

  `include "ckb_assert.svh"
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_ready_after_init, req_ready_o |-> init_done)
  `CKB_ASSERT(a_no_take_when_forced, walk_force |-> !req_take)
  `CKB_ASSERT(a_one_op_per_set_12, !(s1_valid_q && s2_valid_q && (s1_q.set == s2_q.set)))
  `CKB_ASSERT(a_one_op_per_set_13, !(s1_valid_q && s3_valid_q && (s1_q.set == s3_q.set)))
  `CKB_ASSERT(a_one_op_per_set_23, !(s2_valid_q && s3_valid_q && (s2_q.set == s3_q.set)))
  `CKB_ASSERT(a_write_has_op, s4_we_q |-> s4_valid_q)
  `CKB_ASSERT(a_s1_stall_bounded, s1_stall [* 3] |=> !s1_stall)
  `CKB_ASSERT(a_no_result_in_init, !init_done |-> !rsp_valid_o)
  `CKB_ASSERT(a_fault_one_code, fault_o.valid |-> (fault_o.code == HFC_SF_PAR))
  `CKB_ASSERT_KNOWN(a_outputs_known, {req_ready_o, rsp_valid_o, walk_done_o, init_done_o,
                                      fault_o.valid, inj_fire_o, evict_event_o})
  `CKB_COVER(c_set_hold, req_valid_i && req_in_flight)
  `CKB_COVER(c_bank_stall, req_valid_i && s1_stall)
  `CKB_COVER(c_forced_walk_over_request, req_valid_i && walk_force && walk_take)
  `CKB_COVER(c_victim, evict_event_o)
  `CKB_COVER(c_full, rsp_valid_o && (rsp_o.res == SFR_FULL))
  `CKB_COVER(c_applied_on_held_way, rsp_valid_o && (rsp_o.res == SFR_APPLIED) && !rsp_o.freed)
  `CKB_COVER(c_hand_over, rsp_valid_o && (rsp_o.op == SF_FINAL) && !rsp_o.hit)
  `CKB_COVER(c_parity, fault_o.valid)
  // verilator lint_on SYNCASYNCNET

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `CKB_ASSERT(a_one_access, !(g_bank[b].rd && g_bank[b].wr))
  end

endmodule
