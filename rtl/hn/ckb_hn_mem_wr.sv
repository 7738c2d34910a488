// Memory write path: write order, write buffer, AW and W issue on ID 0, B checks and completions.
module ckb_hn_mem_wr
  import ckb_pkg::*;
  import ckb_hn_pkg::*;
#(
    localparam int unsigned NumFaults = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // TRANSACTION TABLE
    input  logic              wr_valid_i,
    input  ckb_hn_mem_wr_t    wr_i,
    output logic              wr_ready_o,
    output logic              wr_done_valid_o,
    output ckb_hn_mem_wdone_t wr_done_o,
    input  logic              wdata_valid_i,
    input  ckb_hn_wbeat_t     wdata_i,

    // AW TOWARD THE PIN SLICE
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic [LineAddrW-1:0] aw_laddr_o,
    output logic [AddrBytes-1:0] aw_apar_o,

    // W PINS
    output logic                 m_wvalid_o,
    input  logic                 m_wready_i,
    output logic [    HalfW-1:0] m_wdata_o,
    output logic [HalfBytes-1:0] m_wstrb_o,
    output logic                 m_wlast_o,
    output logic [HalfBytes-1:0] m_wdata_par_o,
    output logic [          3:0] m_wstrb_par_o,
    output logic                 m_wlast_par_o,

    // B PINS
    input  logic              m_bvalid_i,
    output logic              m_bready_o,
    input  logic [MemIdW-1:0] m_bid_i,
    input  logic [       1:0] m_bresp_i,
    input  logic [       1:0] m_bpar_i,

    // SAFETY
    input  logic                          tick_i,
    input  logic          [          7:0] mem_timeout_i,
    output ckb_hn_fault_t [NumFaults-1:0] fault_o,
    // verilator lint_off UNUSEDSIGNAL
    input  ckb_hn_inj_t                   inj_i,          // agent field unused
    // verilator lint_on UNUSEDSIGNAL
    output logic                          inj_fire_o
);

  localparam int unsigned PtrW = WrEntW + 1;
  localparam int unsigned CntW = $clog2(NumWrEnt + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned StrbBytes = HalfBytes / 8;
  localparam int unsigned MaskBytes = LineBytes / 8;
  localparam int unsigned WbufRows = NumWrEnt * MemBeats;
  localparam int unsigned RowW = 320;  // five macro columns
  localparam int unsigned MaskRowW = 128;  // two macro columns
  localparam int unsigned FaultB = 0;
  localparam int unsigned FaultBuf = 1;
  localparam int unsigned FaultTimeout = 2;
  localparam logic [7:0] NoEntry = 8'hFF;

  // W transfer, data first, in the order of the injection bit numbers
  typedef struct packed {
    logic                 lpar;
    logic [StrbBytes-1:0] spar;
    logic [HalfBytes-1:0] dpar;
    logic                 last;
    logic [HalfBytes-1:0] strb;
    logic [HalfW-1:0]     data;
  } wxfer_t;

  // One beat's buffer reads, data first, in the order of the injection bit numbers
  typedef struct packed {
    logic [StrbBytes-1:0] spar;
    logic [HalfBytes-1:0] strb;
    logic [HalfBytes-1:0] dpar;
    logic [HalfW-1:0]     data;
  } wrow_t;

  typedef struct packed {
    logic [MaskBytes-1:0] par;
    logic [LineBytes-1:0] mask;
  } mrow_t;

  typedef struct packed {
    logic [1:0]        par;
    logic [1:0]        resp;
    logic [MemIdW-1:0] id;
  } bbeat_t;

  localparam int unsigned WxferW = $bits(wxfer_t);
  localparam int unsigned WrowW = $bits(wrow_t);
  localparam int unsigned BbeatW = $bits(bbeat_t);
  localparam int unsigned DataRowW = HalfW + HalfBytes;
  localparam int unsigned MrowW = $bits(mrow_t);

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // WRITE ORDER
  // Entries in application order, with one pointer each for AW, W and completion
  logic [  WrEntW-1:0] ord_entry_q                                [NumWrEnt];
  logic [NumWrEnt-1:0] ord_skip_q;
  logic [    PtrW-1:0] tail_q;
  logic [    PtrW-1:0] aw_ptr_q;
  logic [    PtrW-1:0] w_ptr_q;
  logic                w_beat_q;
  logic [    PtrW-1:0] cpl_ptr_q;
  logic [    PtrW-1:0] tail_d;
  logic [    PtrW-1:0] aw_ptr_d;
  logic [    PtrW-1:0] w_ptr_d;
  logic                w_beat_d;
  logic [    PtrW-1:0] cpl_ptr_d;
  logic                wr_take;
  logic                wr_ready_q;
  logic                stop_q;  // writes stopped after a failed B

  assign wr_ready_o = wr_ready_q;
  assign wr_take = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_skip_q <= '0;
      for (int unsigned i = 0; i < NumWrEnt; i++) begin
        ord_entry_q[i] <= '0;
      end
    end else if (wr_take) begin
      ord_entry_q[tail_q[WrEntW-1:0]] <= wr_i.entry;
      ord_skip_q[tail_q[WrEntW-1:0]]  <= wr_i.skip;
    end
  end

  // ENTRY ADDRESSES AND DATA ARRIVAL
  logic [LineAddrW-1:0] laddr_q  [NumWrEnt];
  logic [AddrBytes-1:0] apar_q   [NumWrEnt];
  logic [ MemBeats-1:0] present_q[NumWrEnt];
  logic [ MemBeats-1:0] present_d[NumWrEnt];

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      laddr_q[wr_i.entry] <= wr_i.laddr;
      apar_q[wr_i.entry]  <= wr_i.apar;
    end
  end

  // STROBES
  mrow_t mask_in;
  // Row bits above the parity are spare
  // verilator lint_off UNUSEDSIGNAL
  logic [MaskRowW-1:0] mask_ram_row;
  // verilator lint_on UNUSEDSIGNAL
  logic w_read;
  logic [WrEntW-1:0] w_sel_entry_q;
  logic w_sel_beat_q;

  always_comb begin
    mask_in.mask = wr_i.mask;
    for (int unsigned b = 0; b < MaskBytes; b++) begin
      mask_in.par[b] = odd_par8(wr_i.mask[8*b+:8]);
    end
  end

  ckb_ram_1r1w #(
      .Depth(NumWrEnt),
      .Width(MaskRowW)
  ) u_mask (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_take),
      .wr_addr_i(wr_i.entry),
      .wr_data_i(MaskRowW'(mask_in)),
      .rd_en_i  (w_read),
      .rd_addr_i(w_sel_entry_q),
      .rd_data_o(mask_ram_row)
  );

  // WRITE BUFFER
  // verilator lint_off UNUSEDSIGNAL
  logic [RowW-1:0] data_ram_row;
  // verilator lint_on UNUSEDSIGNAL

  ckb_ram_1r1w #(
      .Depth(WbufRows),
      .Width(RowW)
  ) u_wbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wdata_valid_i),
      .wr_addr_i({wdata_i.entry, wdata_i.beat}),
      .wr_data_i(RowW'({wdata_i.dpar, wdata_i.data})),
      .rd_en_i  (w_read),
      .rd_addr_i({w_sel_entry_q, w_sel_beat_q}),
      .rd_data_o(data_ram_row)
  );

  // INJECTION
  logic inj_fired_q;
  logic inj_live;
  logic inj_b_fire;
  logic inj_buf_take;
  logic inj_w_fire;

  assign inj_live = inj_i.armed && !inj_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else if (!inj_i.armed) begin
      inj_fired_q <= 1'b0;
    end else if (inj_fire_o) begin
      inj_fired_q <= 1'b1;
    end
  end

  assign inj_fire_o = inj_b_fire || inj_buf_take || inj_w_fire;

  // AW ISSUE
  // Entries with skip are passed over. Every other entry waits for both of its data beats.
  logic [WrEntW-1:0] aw_entry;
  logic              aw_skip;
  logic              aw_head;
  logic              aw_pass;
  logic              aw_issue;
  logic              aw_free;
  logic              aw_sel_valid_q;
  logic [WrEntW-1:0] aw_sel_entry_q;

  assign aw_entry = ord_entry_q[aw_ptr_q[WrEntW-1:0]];
  assign aw_skip  = ord_skip_q[aw_ptr_q[WrEntW-1:0]];
  assign aw_head  = (aw_ptr_q != tail_q);
  assign aw_free  = !aw_sel_valid_q || aw_ready_i;
  assign aw_pass  = aw_head && aw_skip && !stop_q;
  assign aw_issue = aw_head && !aw_skip && !stop_q && (present_q[aw_entry] == '1) && aw_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sel_valid_q <= 1'b0;
      aw_sel_entry_q <= '0;
    end else if (aw_issue) begin
      aw_sel_valid_q <= 1'b1;
      aw_sel_entry_q <= aw_entry;
    end else if (aw_ready_i || stop_q) begin
      aw_sel_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_sel_valid_q && !stop_q;
  assign aw_laddr_o = laddr_q[aw_sel_entry_q];
  assign aw_apar_o  = apar_q[aw_sel_entry_q];

  // W ISSUE
  // A beat is issued only when the output queue has room for it after every beat on the way.
  logic [ WrEntW-1:0] w_entry;
  logic               w_skip;
  logic               w_head;
  logic               w_pass;
  logic               w_issue;
  logic [OutCntW-1:0] w_slots_q;
  logic               w_pop;
  logic               w_sel_valid_q;

  assign w_entry = ord_entry_q[w_ptr_q[WrEntW-1:0]];
  assign w_skip = ord_skip_q[w_ptr_q[WrEntW-1:0]];
  assign w_head = (w_ptr_q != tail_q);
  assign w_pass = w_head && w_skip && !stop_q;
  assign w_issue = w_head && !w_skip && !stop_q && present_q[w_entry][w_beat_q] &&
      (w_slots_q < OutCntW'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_sel_valid_q <= 1'b0;
      w_sel_entry_q <= '0;
      w_sel_beat_q  <= 1'b0;
      w_slots_q     <= '0;
    end else begin
      w_sel_valid_q <= w_issue;
      if (w_issue) begin
        w_sel_entry_q <= w_entry;
        w_sel_beat_q  <= w_beat_q;
      end
      w_slots_q <= w_slots_q + OutCntW'(w_issue) - OutCntW'(w_pop);
    end
  end

  assign w_read = w_sel_valid_q;
  assign inj_buf_take = inj_live && (inj_i.point == HINJ_WBUF) && w_read;

  logic              row_valid_q;
  logic [WrEntW-1:0] row_entry_q;
  logic              row_beat_q;
  logic              row_flip_q;
  logic [       8:0] row_flip_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_flip_q  <= 1'b0;
    end else begin
      row_valid_q <= w_read;
      row_flip_q  <= inj_buf_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_read) begin
      row_entry_q    <= w_sel_entry_q;
      row_beat_q     <= w_sel_beat_q;
      row_flip_bit_q <= inj_i.bit_idx;
    end
  end

  // W BEAT ASSEMBLY
  mrow_t  mask_row;
  wrow_t  row_read;
  wrow_t  row;
  logic   row_bad;
  wxfer_t w_in;
  wxfer_t w_flip;

  assign mask_row = mask_ram_row[MrowW-1:0];

  always_comb begin
    row_read.data = data_ram_row[HalfW-1:0];
    row_read.dpar = data_ram_row[DataRowW-1:HalfW];
    row_read.strb = mask_row.mask[HalfBytes*row_beat_q+:HalfBytes];
    row_read.spar = mask_row.par[StrbBytes*row_beat_q+:StrbBytes];
  end

  assign row = row_flip_q ? (row_read ^ (WrowW'(1) << row_flip_bit_q)) : row_read;

  always_comb begin
    row_bad = (odd_par_flit(row.data) != row.dpar);
    for (int unsigned b = 0; b < StrbBytes; b++) begin
      if (odd_par8(row.strb[8*b+:8]) != row.spar[b]) begin
        row_bad = 1'b1;
      end
    end
    row_bad = row_bad && row_valid_q;
  end

  assign w_in = '{
          lpar: odd_par8({7'b0, row_beat_q}),
          spar: row.spar,
          dpar: row.dpar,
          last: row_beat_q,
          strb: row.strb,
          data: row.data
      };

  assign inj_w_fire = inj_live && (inj_i.point == HINJ_MEM_W) && row_valid_q;
  assign w_flip = inj_w_fire ? (w_in ^ (WxferW'(1) << inj_i.bit_idx)) : w_in;

  // W OUTPUT QUEUE
  logic   w_push_ready;
  wxfer_t w_head_xfer;

  // verilator lint_off PINCONNECTEMPTY
  ckb_fifo #(
      .Width(WxferW),
      .Depth(OutDepth)
  ) u_wout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(row_valid_q),
      .push_ready_o(w_push_ready),
      .push_data_i (w_flip),
      .pop_valid_o (m_wvalid_o),
      .pop_ready_i (m_wready_i),
      .pop_data_o  (w_head_xfer),
      .count_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign w_pop = m_wvalid_o && m_wready_i;
  assign m_wdata_o = w_head_xfer.data;
  assign m_wstrb_o = w_head_xfer.strb;
  assign m_wlast_o = w_head_xfer.last;
  assign m_wdata_par_o = w_head_xfer.dpar;
  assign m_wstrb_par_o = w_head_xfer.spar;
  assign m_wlast_par_o = w_head_xfer.lpar;

  // B PIN REGISTER
  bbeat_t b_in;
  bbeat_t b_flip;
  bbeat_t b_q;
  logic   b_in_ready;
  logic   b_valid;
  logic   b_take;

  assign m_bready_o = b_in_ready && run_q;
  assign b_in = '{par: m_bpar_i, resp: m_bresp_i, id: m_bid_i};
  assign inj_b_fire = inj_live && (inj_i.point == HINJ_MEM_B) && m_bvalid_i && m_bready_o;
  assign b_flip = inj_b_fire ? (b_in ^ (BbeatW'(1) << inj_i.bit_idx)) : b_in;

  ckb_skid #(
      .Width(BbeatW)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_bvalid_i && m_bready_o),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_flip),
      .out_valid_o(b_valid),
      .out_ready_i(b_take),
      .out_data_o (b_q)
  );

  logic b_id_par;
  logic b_resp_par;
  logic b_ctl_bad;
  logic b_resp_bad;

  assign b_id_par   = odd_par8(8'(b_q.id));
  assign b_resp_par = odd_par8(8'(b_q.resp));
  assign b_ctl_bad  = (b_id_par != b_q.par[0]) || (b_resp_par != b_q.par[1]) || (b_q.id != '0);
  assign b_resp_bad = (b_q.resp != AXI_RESP_OKAY);

  // COMPLETION
  // The head completes at once when it is a skip entry or writes have stopped, else with its B.
  // A B that arrives while a skip entry is at the head waits for it.
  logic [WrEntW-1:0] cpl_entry;
  logic              cpl_skip;
  logic              cpl_head;
  logic              cpl_data;
  logic              cpl_sent;
  logic              cpl_go;
  logic              cpl_err;
  logic              b_match;
  logic              b_stray;
  logic              stop_set;

  assign cpl_entry = ord_entry_q[cpl_ptr_q[WrEntW-1:0]];
  assign cpl_skip  = ord_skip_q[cpl_ptr_q[WrEntW-1:0]];
  assign cpl_head  = (cpl_ptr_q != tail_q);
  assign cpl_data  = (present_q[cpl_entry] == '1);
  assign cpl_sent  = (aw_ptr_q != cpl_ptr_q) && (w_ptr_q != cpl_ptr_q);

  always_comb begin
    cpl_go  = 1'b0;
    cpl_err = 1'b0;
    b_match = 1'b0;
    b_stray = 1'b0;
    b_take  = 1'b0;
    if (cpl_head && cpl_data && (cpl_skip || stop_q)) begin
      cpl_go  = 1'b1;
      cpl_err = stop_q;
    end else if (b_valid && !stop_q && cpl_head && !cpl_skip && cpl_sent) begin
      cpl_go  = 1'b1;
      cpl_err = b_ctl_bad || b_resp_bad;
      b_match = 1'b1;
      b_take  = 1'b1;
    end
    if (b_valid && !b_match) begin
      if (stop_q) begin
        b_take = 1'b1;
      end else if (!cpl_head || (!cpl_skip && !cpl_sent)) begin
        b_take  = 1'b1;
        b_stray = 1'b1;
      end
    end
  end

  assign stop_set = (b_match && cpl_err) || b_stray;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (stop_set) begin
      stop_q <= 1'b1;
    end
  end

  logic              done_valid_q;
  ckb_hn_mem_wdone_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= cpl_go;
      if (cpl_go) begin
        done_q <= '{entry: cpl_entry, err: cpl_err};
      end
    end
  end

  assign wr_done_valid_o = done_valid_q;
  assign wr_done_o       = done_q;

  // POINTERS
  // Once writes have stopped, completion drags the AW and W pointers along.
  logic [CntW-1:0] count_d;

  always_comb begin
    tail_d    = tail_q + PtrW'(wr_take);
    cpl_ptr_d = cpl_ptr_q + PtrW'(cpl_go);
    aw_ptr_d  = aw_ptr_q + PtrW'(aw_pass || aw_issue);
    w_ptr_d   = w_ptr_q;
    w_beat_d  = w_beat_q;
    if (w_pass) begin
      w_ptr_d = w_ptr_q + 1'b1;
    end else if (w_issue) begin
      w_beat_d = !w_beat_q;
      if (w_beat_q) begin
        w_ptr_d = w_ptr_q + 1'b1;
      end
    end
    if (cpl_go && (aw_ptr_q == cpl_ptr_q)) begin
      aw_ptr_d = cpl_ptr_d;
    end
    if (cpl_go && (w_ptr_q == cpl_ptr_q)) begin
      w_ptr_d  = cpl_ptr_d;
      w_beat_d = 1'b0;
    end
    count_d = CntW'(tail_d - cpl_ptr_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q     <= '0;
      cpl_ptr_q  <= '0;
      aw_ptr_q   <= '0;
      w_ptr_q    <= '0;
      w_beat_q   <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      tail_q     <= tail_d;
      cpl_ptr_q  <= cpl_ptr_d;
      aw_ptr_q   <= aw_ptr_d;
      w_ptr_q    <= w_ptr_d;
      w_beat_q   <= w_beat_d;
      wr_ready_q <= run_q && (count_d < CntW'(NumWrEnt));
    end
  end

  // DATA ARRIVAL
  always_comb begin
    present_d = present_q;
    if (cpl_go) begin
      present_d[cpl_entry] = '0;
    end
    if (wdata_valid_i) begin
      present_d[wdata_i.entry][wdata_i.beat] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumWrEnt; e++) begin
        present_q[e] <= '0;
      end
    end else begin
      present_q <= present_d;
    end
  end

  // TIMEOUT
  // The age runs while the head waits for its B and restarts with every B taken.
  logic       b_wait;
  logic [7:0] b_age_q;
  logic       b_late_q;
  logic       b_expired;

  assign b_wait = !stop_q && cpl_head && !cpl_skip && cpl_sent;
  assign b_expired = b_wait && !b_late_q && (mem_timeout_i != '0) && (b_age_q >= mem_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_age_q  <= '0;
      b_late_q <= 1'b0;
    end else if (!b_wait || b_match) begin
      b_age_q  <= '0;
      b_late_q <= 1'b0;
    end else begin
      if (tick_i && (b_age_q != '1)) begin
        b_age_q <= b_age_q + 1'b1;
      end
      if (b_expired) begin
        b_late_q <= 1'b1;
      end
    end
  end

  // FAULTS
  // A B that fails its control parity, carries a nonzero ID or answers no write is a control
  // fault. Either kind of B fault stops the writes. Once they have stopped, a B may still answer a
  // write that was on its way to the pins, so it is reported only when it fails its checks, and
  // without an entry.
  ckb_hn_fault_t [NumFaults-1:0] fault_q;
  ckb_hn_fault_e                 b_code;
  logic                          b_late_bad;

  assign b_late_bad = stop_q && b_valid && (b_ctl_bad || b_resp_bad);
  assign b_code = (b_stray || b_ctl_bad) ? HFC_MEM_BCTL_PAR : HFC_MEM_BRESP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q[FaultB] <= '{
          valid: stop_set || b_late_bad,
          code: b_code,
          index: (b_stray || stop_q) ? NoEntry : 8'(cpl_entry),
          default: '0
      };
      fault_q[FaultBuf] <= '{
          valid: row_bad,
          code: HFC_BUF_PAR,
          index: 8'(NumReqTrk) + 8'(row_entry_q),
          default: '0
      };
      fault_q[FaultTimeout] <= '{
          valid: b_expired,
          code: HFC_MEM_TIMEOUT,
          index: 8'(NumReqTrk) + 8'(cpl_entry),
          default: '0
      };
    end
  end

  assign fault_o = fault_q;

  // ENTRIES IN THE ORDER, FOR THE CHECKS
  logic [NumWrEnt-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (cpl_go) begin
        queued_q[cpl_entry] <= 1'b0;
      end
      if (wr_take) begin
        queued_q[wr_i.entry] <= 1'b1;
      end
    end
  end

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT_HANDSHAKE(a_wr, wr_valid_i, wr_ready_o, wr_i)
  // An AW not yet in the pin slice is withdrawn when writes stop
  `CKB_ASSERT(a_aw_hold, (aw_valid_o && !aw_ready_i) |=> (aw_valid_o || stop_q))
  `CKB_ASSERT(a_aw_stable, (aw_valid_o && !aw_ready_i) |=> $stable({aw_laddr_o, aw_apar_o}))
  `CKB_ASSERT_HANDSHAKE(a_w_pins, m_wvalid_o, m_wready_i, w_head_xfer)
  `CKB_ASSERT(a_entry_unique, wr_take |-> !queued_q[wr_i.entry])
  `CKB_ASSERT(a_wdata_once, wdata_valid_i |-> !present_q[wdata_i.entry][wdata_i.beat])
  `CKB_ASSERT(a_count_range, CntW'(tail_q - cpl_ptr_q) <= CntW'(NumWrEnt))
  `CKB_ASSERT(a_aw_behind_tail, CntW'(aw_ptr_q - cpl_ptr_q) <= CntW'(tail_q - cpl_ptr_q))
  `CKB_ASSERT(a_w_behind_tail, CntW'(w_ptr_q - cpl_ptr_q) <= CntW'(tail_q - cpl_ptr_q))
  `CKB_ASSERT(a_w_slots_range, w_slots_q <= OutCntW'(OutDepth))
  `CKB_ASSERT(a_w_room, row_valid_q |-> w_push_ready)
  `CKB_ASSERT(a_w_beat_whole, w_beat_q |-> (w_head && !w_skip))
  `CKB_ASSERT(a_no_issue_stopped, stop_q |-> !(aw_issue || w_issue))
  `CKB_ASSERT(a_done_in_order, cpl_go |-> queued_q[cpl_entry])
  `CKB_COVER(c_skip_done, cpl_go && cpl_skip && !stop_q)
  `CKB_COVER(c_b_waits_for_skip, b_valid && cpl_head && cpl_skip && !cpl_data)
  `CKB_COVER(c_aw_before_w, aw_issue && (w_ptr_q == aw_ptr_q) && !w_issue)
  `CKB_COVER(c_w_before_aw, w_issue && (w_ptr_q == aw_ptr_q) && !aw_issue)
  `CKB_COVER(c_bresp_stop, b_match && b_resp_bad)
  `CKB_COVER(c_w_full, w_slots_q == OutCntW'(OutDepth))
  `CKB_COVER(c_inject_wbuf, inj_buf_take)
  // verilator lint_on SYNCASYNCNET

endmodule
