// Memory read path: AR requests, R checks, read buffer and DAT out beats per request tracker.
module ckb_hn_mem_rd
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    parameter  int unsigned NumAgents = 4,
    localparam int unsigned NumFaults = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // TRANSACTION TABLE
    input  logic                         rd_valid_i,
    input  ckb_hn_mem_rd_t               rd_i,
    output logic                         rd_ready_o,
    output logic                         rd_done_valid_o,
    output logic           [ReqTrkW-1:0] rd_done_trk_o,

    // AR TOWARD THE PIN SLICE
    output logic                 ar_valid_o,
    input  logic                 ar_ready_i,
    output logic [   MemIdW-1:0] ar_id_o,
    output logic [LineAddrW-1:0] ar_laddr_o,
    output logic [AddrBytes-1:0] ar_apar_o,

    // R PINS
    input  logic                 m_rvalid_i,
    output logic                 m_rready_o,
    input  logic [   MemIdW-1:0] m_rid_i,
    input  logic [    HalfW-1:0] m_rdata_i,
    input  logic [          1:0] m_rresp_i,
    input  logic                 m_rlast_i,
    input  logic [HalfBytes-1:0] m_rdata_par_i,
    input  logic [          1:0] m_rctl_par_i,

    // DAT OUT
    output logic                         dato_valid_o,
    output logic         [   AgentW-1:0] dato_agent_o,
    output ckb_hn_beat_t                 dato_o,
    input  logic         [NumAgents-1:0] dato_ready_i,
    input  logic         [NumAgents-1:0] dato_room_i,   // a beat picked now has a credit
    output logic         [NumAgents-1:0] dato_rsv_o,    // the beat picked a cycle ago takes it
    input  logic         [NumAgents-1:0] down_i,
    output logic         [NumReqTrk-1:0] dato_wait_o,   // a beat waits for its agent's credit

    // SAFETY
    input  logic                          tick_i,
    input  logic          [          7:0] mem_timeout_i,
    output ckb_hn_fault_t [NumFaults-1:0] fault_o,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_inj_t                   inj_i,          // agent field unused
    // verilator lint_on UNUSEDSIGNAL
    output logic                          inj_fire_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned RbufRows = NumReqTrk * MemBeats;
  localparam int unsigned FaultRctl = 0;
  localparam int unsigned FaultRresp = 1;
  localparam int unsigned FaultRdata = 2;
  localparam int unsigned FaultBuf = 3;
  localparam int unsigned FaultTimeout = 4;

  // ID, response, last and control parity first, in the order of the injection bit numbers
  typedef struct packed {
    logic [HalfBytes-1:0] dpar;
    logic [HalfW-1:0]     data;
    logic [1:0]           cpar;
    logic                 last;
    logic [1:0]           resp;
    logic [MemIdW-1:0]    id;
  } rbeat_t;

  typedef struct packed {
    logic [HalfBytes-1:0] dpar;
    logic [HalfW-1:0]     data;
  } row_t;

  typedef struct packed {
    logic [AgentW-1:0]  agent;
    logic [ReqTrkW-1:0] trk;
    ckb_hn_beat_t       beat;
  } out_t;

  localparam int unsigned RbeatW = $bits(rbeat_t);
  localparam int unsigned RowUsedW = $bits(row_t);
  localparam int unsigned RowW = 320;  // five macro columns

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  logic [MaxAgents-1:0] ready_all;
  logic [MaxAgents-1:0] room_all;
  logic [MaxAgents-1:0] down_all;

  assign ready_all = MaxAgents'(dato_ready_i);
  assign room_all  = MaxAgents'(dato_room_i);
  assign down_all  = MaxAgents'(down_i);

  // TRACKER TABLE
  logic [NumReqTrk-1:0] busy_q, busy_d;
  logic [NumReqTrk-1:0] zero_q, zero_d;  // error answer, no memory read
  logic [AgentW-1:0] agent_q[NumReqTrk];
  logic [  TxnW-1:0] txn_q  [NumReqTrk];
  logic [MemBeats-1:0] arr_q[NumReqTrk], arr_d[NumReqTrk];  // beat in the buffer
  logic [MemBeats-1:0] pick_q[NumReqTrk], pick_d[NumReqTrk];  // beat sent on or dropped
  logic [MemBeats-1:0] left_q[NumReqTrk], left_d[NumReqTrk];  // beat gone from the unit
  logic [MemBeats-1:0] rerr_q[NumReqTrk], rerr_d[NumReqTrk];  // RRESP not OKAY
  logic [MemBeats-1:0] pbad_q[NumReqTrk], pbad_d[NumReqTrk];  // data parity bad at the pins
  logic [7:0] age_q[NumReqTrk], age_d[NumReqTrk];
  logic [NumReqTrk-1:0] late_q, late_d;
  logic [NumReqTrk-1:0] trk_down;
  logic [NumReqTrk-1:0] trk_room;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_trk_agent
    assign trk_down[t] = down_all[agent_q[t]];
    assign trk_room[t] = room_all[agent_q[t]];
  end

  // REQUESTS AND AR
  logic rd_take;

  assign rd_ready_o = run_q && ar_ready_i;
  assign rd_take = rd_valid_i && rd_ready_o;
  assign ar_valid_o = rd_valid_i && run_q && !rd_i.err;
  assign ar_id_o = MemIdW'(rd_i.trk);
  assign ar_laddr_o = rd_i.laddr;
  assign ar_apar_o = rd_i.apar;

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      agent_q[rd_i.trk] <= rd_i.agent;
      txn_q[rd_i.trk]   <= rd_i.txn;
    end
  end

  // INJECTION
  logic inj_fired_q;
  logic inj_r_fire;
  logic inj_buf_take;

  assign inj_r_fire = inj_i.armed && (inj_i.point == HINJ_MEM_R) && !inj_fired_q && m_rvalid_i &&
      m_rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_r_fire || inj_buf_take) begin
      inj_fired_q <= 1'b1;
    end
  end

  assign inj_fire_o = inj_r_fire || inj_buf_take;

  // R PIN REGISTER
  // The beat's own checks and its tracker decode are made at the pins and registered with the
  // beat, so the tracker lookup behind the register starts from flops.
  rbeat_t               r_in;
  rbeat_t               r_next;
  // Control parity is checked at the pins
  // verilator lint_off UNUSEDSIGNAL
  rbeat_t               r_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                 r_valid_q;
  logic [NumReqTrk-1:0] r_trk_oh_q;
  logic                 r_head_ok_q;  // ID in range, control parity good

  assign m_rready_o = run_q;
  assign r_in = '{
          dpar: m_rdata_par_i,
          data: m_rdata_i,
          cpar: m_rctl_par_i,
          last: m_rlast_i,
          resp: m_rresp_i,
          id: m_rid_i
      };
  assign r_next = inj_r_fire ? (r_in ^ (RbeatW'(1) << inj_i.bit_idx)) : r_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_rvalid_i && m_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_rvalid_i && m_rready_o) begin
      r_q         <= r_next;
      r_trk_oh_q  <= NumReqTrk'(1) << r_next.id[ReqTrkW-1:0];
      r_head_ok_q <= (r_next.id[MemIdW-1:ReqTrkW] == '0) &&
          (odd_par8(8'(r_next.id)) == r_next.cpar[0]) &&
          (odd_par8({5'b0, r_next.last, r_next.resp}) == r_next.cpar[1]);
    end
  end

  // R CHECKS
  // A beat whose control bytes fail, or that no read is waiting for, is dropped. Its ID cannot
  // be trusted, so it is reported with the ID as received. A good beat is written to the buffer
  // here and recorded in its tracker a cycle later, so the beat ahead of it may still be on its
  // way to the tracker.
  logic [  ReqTrkW-1:0] r_trk;
  logic [ MemBeats-1:0] now_arr[NumReqTrk];
  logic [NumReqTrk-1:0] now_first;
  logic [NumReqTrk-1:0] now_second;
  logic                 r_pos;
  logic                 r_expected;
  logic                 r_write;
  logic                 r_resp_bad;
  logic [HalfBytes-1:0] r_data_par;
  logic                 r_data_bad;
  logic                 rec_valid_q;
  logic [NumReqTrk-1:0] rec_trk_oh_q;
  logic [  ReqTrkW-1:0] rec_trk_q;
  logic                 rec_pos_q;
  logic                 rec_resp_bad_q;
  logic                 rec_data_bad_q;

  assign r_trk = r_q.id[ReqTrkW-1:0];

  // Which beat each tracker waits for, the beat being recorded included
  for (genvar t = 0; t < NumReqTrk; t++) begin : g_now
    always_comb begin
      now_arr[t] = arr_q[t];
      if (rec_valid_q && rec_trk_oh_q[t]) begin
        now_arr[t][rec_pos_q] = 1'b1;
      end
    end

    assign now_first[t]  = busy_q[t] && !zero_q[t] && (now_arr[t] == 2'b00);
    assign now_second[t] = busy_q[t] && !zero_q[t] && (now_arr[t] == 2'b01);
  end

  always_comb begin
    r_pos = 1'b0;
    for (int unsigned t = 0; t < NumReqTrk; t++) begin
      r_pos = r_pos | (r_trk_oh_q[t] && now_arr[t][0]);
    end
  end

  assign r_expected = r_q.last ? ((r_trk_oh_q & now_second) != '0) :
      ((r_trk_oh_q & now_first) != '0);
  assign r_write = r_valid_q && r_head_ok_q && r_expected;
  assign r_resp_bad = (r_q.resp != AXI_RESP_OKAY);
  assign r_data_par = odd_par_flit(r_q.data);
  assign r_data_bad = (r_data_par != r_q.dpar);

  // RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= r_write;
    end
  end

  // Loaded every cycle, so the check result gates only the valid bit
  always_ff @(posedge clk_i) begin
    rec_trk_oh_q   <= r_trk_oh_q;
    rec_trk_q      <= r_trk;
    rec_pos_q      <= r_pos;
    rec_resp_bad_q <= r_resp_bad;
    rec_data_bad_q <= r_data_bad;
  end

  // DAT OUT PICK
  // A beat is picked only when its agent's port has a credit left for it, so the output queue
  // never waits on one agent. The queue's own count still bounds the picks on the way.
  logic [NumReqTrk-1:0] beat_next;
  logic [NumReqTrk-1:0] want;
  logic [NumReqTrk-1:0] room_wait_q;
  logic [NumReqTrk-1:0] pick_oh;
  logic [  ReqTrkW-1:0] pick_trk;
  logic                 pick_go;
  logic                 pick_beat;
  logic [  OutCntW-1:0] slots_q;
  logic                 slot_free;
  logic                 out_pop;

  assign slot_free = (slots_q < OutCntW'(OutDepth));

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_want
    assign beat_next[t] = busy_q[t] && !trk_down[t] &&
        ((arr_q[t][0] && !pick_q[t][0]) || (arr_q[t][1] && pick_q[t][0] && !pick_q[t][1]));
    assign want[t] = slot_free && beat_next[t] && trk_room[t];
  end

  // Waits for the agent's credit, for the transaction table's answer timeout. A beat that waits
  // only for a slot or its turn at the pick is not counted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_wait_q <= '0;
    end else begin
      room_wait_q <= beat_next & ~trk_room;
    end
  end

  assign dato_wait_o = room_wait_q;

  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (want),
      .advance_i  (1'b1),
      .gnt_o      (pick_oh),
      .gnt_idx_o  (pick_trk),
      .gnt_valid_o(pick_go)
  );

  assign pick_beat = pick_q[pick_trk][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      slots_q <= slots_q + OutCntW'(pick_go) - OutCntW'(out_pop);
    end
  end

  // BUFFER READ
  logic               sel_valid_q;
  logic [ReqTrkW-1:0] sel_trk_q;
  logic               sel_beat_q;
  logic               sel_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_trk_q   <= '0;
      sel_beat_q  <= 1'b0;
    end else begin
      sel_valid_q <= pick_go;
      sel_trk_q   <= pick_trk;
      sel_beat_q  <= pick_beat;
    end
  end

  assign sel_read = sel_valid_q && !zero_q[sel_trk_q];

  // CREDIT RESERVATION
  for (genvar a = 0; a < NumAgents; a++) begin : g_rsv
    assign dato_rsv_o[a] = sel_valid_q && (agent_q[sel_trk_q] == AgentW'(a));
  end

  // Rows with a data parity error from the pins are not checked, so a flip waits for a clean row.
  assign inj_buf_take = inj_i.armed && (inj_i.point == HINJ_RBUF) && !inj_fired_q && sel_read &&
      !pbad_q[sel_trk_q][sel_beat_q];

  logic               row_valid_q;
  logic [ReqTrkW-1:0] row_trk_q;
  logic               row_beat_q;
  logic [ AgentW-1:0] row_agent_q;
  logic [   TxnW-1:0] row_txn_q;
  logic               row_zero_q;
  logic               row_rerr_q;
  logic               row_check_q;
  logic               row_flip_q;
  logic [        8:0] row_flip_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_flip_q  <= 1'b0;
    end else begin
      row_valid_q <= sel_valid_q;
      row_flip_q  <= inj_buf_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      row_trk_q      <= sel_trk_q;
      row_beat_q     <= sel_beat_q;
      row_agent_q    <= agent_q[sel_trk_q];
      row_txn_q      <= txn_q[sel_trk_q];
      row_zero_q     <= zero_q[sel_trk_q];
      row_rerr_q     <= rerr_q[sel_trk_q][sel_beat_q];
      row_check_q    <= !pbad_q[sel_trk_q][sel_beat_q];
      row_flip_bit_q <= inj_i.bit_idx;
    end
  end

  // READ BUFFER
  // Row bits above the parity are spare
  // verilator lint_off UNUSEDSIGNAL
  logic [RowW-1:0] ram_row;
  // verilator lint_on UNUSEDSIGNAL
  row_t row;

  ckb_ram_1r1w #(
      .Depth(RbufRows),
      .Width(RowW)
  ) u_rbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (r_write),
      .wr_addr_i({r_trk, r_pos}),
      .wr_data_i(RowW'({r_q.dpar, r_q.data})),
      .rd_en_i  (sel_read),
      .rd_addr_i({sel_trk_q, sel_beat_q}),
      .rd_data_o(ram_row)
  );

  assign row = row_flip_q ? (ram_row[RowUsedW-1:0] ^ (RowUsedW'(1) << row_flip_bit_q)) :
      ram_row[RowUsedW-1:0];

  // BEAT ASSEMBLY
  logic [HalfBytes-1:0] row_par;
  logic                 row_bad;
  out_t                 out_in;

  assign row_par = odd_par_flit(row.data);
  assign row_bad = row_valid_q && !row_zero_q && row_check_q && (row_par != row.dpar);

  always_comb begin
    out_in.agent     = row_agent_q;
    out_in.trk       = row_trk_q;
    out_in.beat.txn  = row_txn_q;
    out_in.beat.beat = row_beat_q;
    if (row_zero_q) begin
      out_in.beat.err  = 1'b1;
      out_in.beat.data = '0;
      out_in.beat.dpar = '1;
    end else begin
      out_in.beat.err  = row_rerr_q || row_bad;
      out_in.beat.data = row.data;
      out_in.beat.dpar = row.dpar;
    end
  end

  // OUTPUT QUEUE
  // Beats of an agent whose link is down leave the queue without being offered.
  logic out_push_ready;
  logic out_valid;
  out_t out_head;
  logic out_down;

  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(row_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_in),
      .pop_valid_o (out_valid),
      .pop_ready_i (out_pop),
      .pop_data_o  (out_head),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_down = down_all[out_head.agent];
  assign out_pop = out_valid && (out_down || ready_all[out_head.agent]);
  assign dato_valid_o = out_valid && !out_down;
  assign dato_agent_o = out_head.agent;
  assign dato_o = out_head.beat;

  // COMPLETION
  logic [NumReqTrk-1:0] done_req;
  logic [NumReqTrk-1:0] done_oh;
  logic [  ReqTrkW-1:0] done_trk;
  logic                 done_go;
  logic                 done_valid_q;
  logic [  ReqTrkW-1:0] done_trk_q;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_done
    assign done_req[t] = busy_q[t] && (left_q[t] == '1);
  end

  ckb_rr_arb #(
      .N(NumReqTrk)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done_req),
      .advance_i  (1'b1),
      .gnt_o      (done_oh),
      .gnt_idx_o  (done_trk),
      .gnt_valid_o(done_go)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_trk_q   <= '0;
    end else begin
      done_valid_q <= done_go;
      done_trk_q   <= done_trk;
    end
  end

  assign rd_done_valid_o = done_valid_q;
  assign rd_done_trk_o   = done_trk_q;

  // TIMEOUT
  logic [NumReqTrk-1:0] waiting;
  logic [NumReqTrk-1:0] expired;
  logic                 late_go;
  logic [  ReqTrkW-1:0] late_trk;

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_wait
    assign waiting[t] = busy_q[t] && !zero_q[t] && (arr_q[t] != '1);
    assign expired[t] = waiting[t] && !late_q[t] && (mem_timeout_i != '0) &&
        (age_q[t] >= mem_timeout_i);
  end

  always_comb begin
    late_go  = 1'b0;
    late_trk = '0;
    for (int t = NumReqTrk - 1; t >= 0; t--) begin
      if (expired[t]) begin
        late_go  = 1'b1;
        late_trk = ReqTrkW'(t);
      end
    end
  end

  // TRACKER UPDATE
  always_comb begin
    busy_d = busy_q;
    zero_d = zero_q;
    arr_d  = arr_q;
    pick_d = pick_q;
    left_d = left_q;
    rerr_d = rerr_q;
    pbad_d = pbad_q;
    age_d  = age_q;
    late_d = late_q;

    // ages, restarted by every beat
    for (int unsigned t = 0; t < NumReqTrk; t++) begin
      if (!waiting[t]) begin
        age_d[t] = '0;
      end else if (tick_i && (age_q[t] != '1)) begin
        age_d[t] = age_q[t] + 1'b1;
      end
    end
    if (late_go) begin
      late_d[late_trk] = 1'b1;
    end

    for (int unsigned t = 0; t < NumReqTrk; t++) begin
      if (rec_valid_q && rec_trk_oh_q[t]) begin
        arr_d[t][rec_pos_q]  = 1'b1;
        rerr_d[t][rec_pos_q] = rec_resp_bad_q;
        pbad_d[t][rec_pos_q] = rec_data_bad_q;
        age_d[t]             = '0;
      end
    end

    if (pick_go) begin
      pick_d[pick_trk][pick_beat] = 1'b1;
    end

    // beats of an agent whose link is down are dropped as they arrive
    for (int unsigned t = 0; t < NumReqTrk; t++) begin
      if (busy_q[t] && trk_down[t]) begin
        pick_d[t] = pick_d[t] | arr_q[t];
        left_d[t] = left_d[t] | (arr_q[t] & ~pick_q[t]);
      end
    end

    if (out_pop) begin
      left_d[out_head.trk][out_head.beat.beat] = 1'b1;
    end

    if (done_go) begin
      busy_d[done_trk] = 1'b0;
    end

    if (rd_take) begin
      busy_d[rd_i.trk] = 1'b1;
      zero_d[rd_i.trk] = rd_i.err;
      arr_d[rd_i.trk]  = rd_i.err ? '1 : '0;
      pick_d[rd_i.trk] = '0;
      left_d[rd_i.trk] = '0;
      rerr_d[rd_i.trk] = '0;
      pbad_d[rd_i.trk] = '0;
      age_d[rd_i.trk]  = '0;
      late_d[rd_i.trk] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      zero_q <= '0;
      late_q <= '0;
      for (int unsigned t = 0; t < NumReqTrk; t++) begin
        arr_q[t]  <= '0;
        pick_q[t] <= '0;
        left_q[t] <= '0;
        rerr_q[t] <= '0;
        pbad_q[t] <= '0;
        age_q[t]  <= '0;
      end
    end else begin
      busy_q <= busy_d;
      zero_q <= zero_d;
      late_q <= late_d;
      arr_q  <= arr_d;
      pick_q <= pick_d;
      left_q <= left_d;
      rerr_q <= rerr_d;
      pbad_q <= pbad_d;
      age_q  <= age_d;
    end
  end

  // FAULTS
  ckb_hn_fault_t [NumFaults-1:0] fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q[FaultRctl] <= '{
          valid: r_valid_q && !r_write,
          code: HFC_MEM_RCTL_PAR,
          index: 8'(r_q.id),
          default: '0
      };
      fault_q[FaultRresp] <= '{
          valid: rec_valid_q && rec_resp_bad_q,
          code: HFC_MEM_RRESP,
          index: 8'(rec_trk_q),
          default: '0
      };
      fault_q[FaultRdata] <= '{
          valid: rec_valid_q && rec_data_bad_q,
          code: HFC_MEM_RDATA_PAR,
          index: 8'(rec_trk_q),
          default: '0
      };
      fault_q[FaultBuf] <= '{
          valid: row_bad,
          code: HFC_BUF_PAR,
          index: 8'(row_trk_q),
          default: '0
      };
      fault_q[FaultTimeout] <= '{
          valid: late_go,
          code: HFC_MEM_TIMEOUT,
          index: 8'(late_trk),
          default: '0
      };
    end
  end

  assign fault_o = fault_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_HANDSHAKE(a_rd, rd_valid_i, rd_ready_o, rd_i)
  `CKB_ASSERT(a_rd_free, rd_take |-> !busy_q[rd_i.trk])
  `CKB_ASSERT(a_beat_trk, r_valid_q |-> (r_trk_oh_q == (NumReqTrk'(1) << r_trk)))
  `CKB_ASSERT(a_rd_agent, rd_take |-> (32'(rd_i.agent) < NumAgents))
  `CKB_ASSERT(a_ar_taken, (ar_valid_o && ar_ready_i) |-> rd_take)
  `CKB_ASSERT(a_slots_range, slots_q <= OutCntW'(OutDepth))
  `CKB_ASSERT(a_out_room, row_valid_q |-> out_push_ready)
  `CKB_ASSERT(a_pick_live, pick_go |-> (busy_q[pick_trk] && !trk_down[pick_trk]))
  `CKB_ASSERT(a_pick_room, pick_go |-> trk_room[pick_trk])
  `CKB_ASSERT(a_rsv_onehot, $onehot0(dato_rsv_o))
  // Every beat at the head is taken at once, or dropped for a down agent
  `CKB_ASSERT(a_out_never_held, out_valid |-> out_pop)
  `CKB_ASSERT(a_pick_onehot, $onehot0(pick_oh))
  `CKB_ASSERT(a_done_onehot, $onehot0(done_oh))
  `CKB_ASSERT(a_done_busy, done_valid_q |-> !busy_q[done_trk_q])
  // A beat offered to an agent whose link goes down is withdrawn and dropped
  `CKB_ASSERT(a_dato_hold,
              (dato_valid_o && !ready_all[dato_agent_o]) |=> (out_down || dato_valid_o))
  `CKB_ASSERT(a_dato_stable, (dato_valid_o && !ready_all[dato_agent_o]) |=> $stable(out_head))
  `CKB_COVER(c_zero_answer, rd_take && rd_i.err)
  `CKB_COVER(c_interleave, out_pop && row_valid_q && (row_trk_q != out_head.trk))
  `CKB_COVER(c_drop_down, out_valid && out_down)
  `CKB_COVER(c_rresp_err, r_write && r_resp_bad)
  `CKB_COVER(c_beats_back_to_back, r_write && rec_valid_q && (rec_trk_q == r_trk))
  `CKB_COVER(c_out_full, slots_q == OutCntW'(OutDepth))
  `CKB_COVER(c_inject_rbuf, inj_buf_take)
  // verilator lint_on SYNCASYNCNET

  for (genvar t = 0; t < NumReqTrk; t++) begin : g_trk_assert
    `CKB_ASSERT(a_left_picked, (left_q[t] & ~pick_q[t]) == '0)
    `CKB_ASSERT(a_picked_arrived, (pick_q[t] & ~arr_q[t]) == '0)
    `CKB_ASSERT(a_beat_order, pick_q[t][1] |-> pick_q[t][0])
  end

endmodule
