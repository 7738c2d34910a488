// Unit testbench of the read engine with an out-of-order data responder.
module tb_rd;
  import ckb_pkg::*;

  parameter int unsigned NumPorts = 1;
  parameter int unsigned NumBursts = 1500;
  parameter int unsigned FullLineOnly = 0;
  parameter int unsigned MaxDelay = 40;

  localparam int unsigned NumTrk = NumRdTrk;
  localparam int unsigned IdsPerPort = (NumPorts == 1) ? 64 : 16;
  localparam int unsigned TimeoutCycles = 400000;

  typedef struct {
    logic [HalfW-1:0]     data;
    logic [HalfBytes-1:0] par;
    ckb_resp_e            resp;
    logic                 last;
    logic                 upper;
    logic                 piece_end;
    logic                 maybe_flip;  // ROB row read that an injection may hit
  } exp_beat_t;

  typedef struct {
    int unsigned          txn;
    int unsigned          beat;
    logic [LineAddrW-1:0] laddr;
    longint unsigned      due;
  } dat_pend_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                         rline_valid;
  logic                         rline_ready;
  ckb_rline_t                   rline;
  logic         [ NumPorts-1:0] r_valid;
  logic         [ NumPorts-1:0] r_ready;
  logic         [   AxiIdW-1:0] r_id          [NumPorts];
  logic         [    HalfW-1:0] r_data        [NumPorts];
  logic         [HalfBytes-1:0] r_par         [NumPorts];
  ckb_resp_e                    r_resp        [NumPorts];
  logic         [ NumPorts-1:0] r_last;
  logic         [ NumPorts-1:0] r_upper;
  logic                         acq_valid;
  logic                         acq_ready;
  ckb_flit_t                    acq_flit;
  logic         [AddrBytes-1:0] acq_apar;
  logic                         dati_valid;
  ckb_dat_hdr_t                 dati_hdr;
  logic         [    HalfW-1:0] dati_data;
  logic         [HalfBytes-1:0] dati_par;
  logic                         dati_perr;
  logic                         flush;
  logic                         flush_force;
  logic                         flush_done;
  logic         [ NumPorts-1:0] port_idle;
  logic                         tick;
  logic         [          7:0] timeout_limit;
  ckb_fault_t   [          1:0] fault;
  ckb_inj_t                     inj;
  logic                         inj_fire;

  ckb_rd #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rline_valid_i  (rline_valid),
      .rline_ready_o  (rline_ready),
      .rline_i        (rline),
      .r_valid_o      (r_valid),
      .r_ready_i      (r_ready),
      .r_id_o         (r_id),
      .r_data_o       (r_data),
      .r_par_o        (r_par),
      .r_resp_o       (r_resp),
      .r_last_o       (r_last),
      .r_upper_o      (r_upper),
      .acq_valid_o    (acq_valid),
      .acq_ready_i    (acq_ready),
      .acq_flit_o     (acq_flit),
      .acq_apar_o     (acq_apar),
      .dati_valid_i   (dati_valid),
      .dati_hdr_i     (dati_hdr),
      .dati_data_i    (dati_data),
      .dati_par_i     (dati_par),
      .dati_perr_i    (dati_perr),
      .flush_i        (flush),
      .flush_force_i  (flush_force),
      .flush_done_o   (flush_done),
      .port_idle_o    (port_idle),
      .tick_i         (tick),
      .timeout_limit_i(timeout_limit),
      .fault_o        (fault),
      .inj_i          (inj),
      .inj_fire_o     (inj_fire)
  );

  // MEMORY CONTENTS
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value * 32'h9E37_79B9;
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x;
  endfunction

  function automatic logic [LineW-1:0] line_data(input logic [LineAddrW-1:0] laddr);
    logic [LineW-1:0] line;
    for (int unsigned w = 0; w < LineW / 32; w++) begin
      line[32*w+:32] = mix(laddr[31:0] ^ (32'(w) << 24) ^ 32'(laddr[33:32]));
    end
    return line;
  endfunction

  // Lines whose home answers with an error status, or whose data arrives with a parity error
  function automatic logic line_err(input logic [LineAddrW-1:0] laddr);
    return (mix(laddr[31:0] ^ 32'h5555) % 23) == 0;
  endfunction

  function automatic logic line_perr(input logic [LineAddrW-1:0] laddr);
    return (mix(laddr[31:0] ^ 32'hAAAA) % 29) == 0;
  endfunction

  function automatic logic [HalfBytes-1:0] half_par(input logic [LineAddrW-1:0] laddr,
                                                    input int unsigned beat);
    logic [HalfBytes-1:0] par;
    par = odd_par_flit(line_data(laddr) [HalfW*beat+:HalfW]);
    if (line_perr(laddr)) begin
      par[laddr[4:0]] = ~par[laddr[4:0]];
    end
    return par;
  endfunction

  // STIMULUS
  ckb_rline_t pieces[$];
  exp_beat_t expect_q[NumPorts][IdsPerPort][$];
  int unsigned total_beats = 0;
  int unsigned seen_beats = 0;
  int unsigned errors = 0;

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic make_piece(input int unsigned port, input int unsigned id, input logic first,
                            input logic last, input logic err, input ckb_resp_e err_resp);
    ckb_rline_t piece;
    int unsigned size;
    int unsigned offset;
    int unsigned fit;
    int unsigned addr;
    logic [LineW-1:0] line;

    piece = '0;
    piece.err = err;
    piece.resp = err ? err_resp : AXI_RESP_OKAY;
    piece.first = first;
    piece.last = last;
    piece.port = PortW'(port);
    piece.id = AxiIdW'(id);
    piece.laddr = LineAddrW'(rand_range(0, 255)) | (LineAddrW'($urandom) << 20);
    piece.apar = odd_par_addr({piece.laddr, 6'b0});

    if (FullLineOnly != 0) begin
      size = 5;
      offset = 0;
      piece.nbeats = 7'd2;
      piece.fixed = 1'b0;
    end else begin
      size = rand_range(0, 5);
      offset = rand_range(0, 63);
      piece.fixed = ($urandom % 8) == 0;
      if (piece.fixed) begin
        piece.nbeats = 7'(rand_range(1, 64));
      end else begin
        fit = (64 - ((offset >> size) << size)) >> size;
        piece.nbeats = 7'(rand_range(1, fit));
      end
    end
    piece.size = 3'(size);
    piece.offset = LineOffW'(offset);

    // Beat k of a piece sits at align(offset, size) + k * 2^size, beat 0 at offset.
    line = line_data(piece.laddr);
    for (int unsigned k = 0; k < piece.nbeats; k++) begin
      exp_beat_t beat;
      if (k == 0 || piece.fixed) begin
        addr = offset;
      end else begin
        addr = ((offset >> size) << size) + k * (1 << size);
      end
      if (addr > 63) begin
        $fatal(1, "testbench: beat address outside the line");
      end
      beat.upper = addr[4];
      beat.last = last && (k == piece.nbeats - 1);
      beat.piece_end = (k == piece.nbeats - 1);
      beat.maybe_flip = !err;
      if (err) begin
        beat.data = '0;
        beat.par  = '1;
        beat.resp = err_resp;
      end else begin
        beat.data = line[HalfW*addr[5]+:HalfW];
        beat.par = half_par(piece.laddr, addr[5]);
        beat.resp = (line_err(piece.laddr) || line_perr(piece.laddr)) ? AXI_RESP_SLVERR :
            AXI_RESP_OKAY;
      end
      expect_q[port][id].push_back(beat);
      total_beats++;
    end
    pieces.push_back(piece);
  endtask

  task automatic make_bursts();
    for (int unsigned b = 0; b < NumBursts; b++) begin
      int unsigned port;
      int unsigned id;
      int unsigned count;
      logic err;
      ckb_resp_e err_resp;

      port = rand_range(0, NumPorts - 1);
      id = rand_range(0, IdsPerPort - 1) % ((b % 3 == 0) ? 2 : IdsPerPort);
      count = rand_range(1, 4);
      err = ($urandom % 16) == 0;
      err_resp = ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      for (int unsigned i = 0; i < count; i++) begin
        make_piece(port, id, i == 0, i == count - 1, err, err_resp);
      end
    end
  endtask

  // PIECE DRIVER
  int unsigned piece_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rline_valid <= 1'b0;
    end else if (!rline_valid || rline_ready) begin
      if (pieces.size() != 0 && ($urandom % 8) >= piece_gap) begin
        rline <= pieces.pop_front();
        rline_valid <= 1'b1;
      end else begin
        rline_valid <= 1'b0;
      end
    end
  end

  // FABRIC RESPONDER
  dat_pend_t pending[$];
  logic [NumTrk-1:0] txn_busy = '0;
  int unsigned acq_ready_pct = 80;

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_ready  <= 1'b0;
      dati_valid <= 1'b0;
      pending.delete();
    end else begin
      acq_ready <= ($urandom % 100) < acq_ready_pct;

      if (acq_valid && acq_ready) begin
        dat_pend_t entry;
        if (acq_flit.op != OP_RD_ONCE || acq_flit.rel_class || acq_flit.addr[5:0] != 0) begin
          $error("acq flit malformed: op %0d addr %h", acq_flit.op, acq_flit.addr);
          errors++;
        end
        if (acq_apar != odd_par_addr(acq_flit.addr)) begin
          $error("acq address parity wrong for %h", acq_flit.addr);
          errors++;
        end
        if (acq_flit.txn >= NumTrk || txn_busy[acq_flit.txn]) begin
          $error("read-once on tracker %0d already outstanding", acq_flit.txn);
          errors++;
        end
        txn_busy[acq_flit.txn] = 1'b1;
        for (int unsigned beat = 0; beat < 2; beat++) begin
          entry.txn   = acq_flit.txn;
          entry.beat  = beat;
          entry.laddr = acq_flit.addr[AddrW-1:LineOffW];
          entry.due   = cycle + rand_range(1, MaxDelay);
          pending.push_back(entry);
        end
      end

      dati_valid <= 1'b0;
      if (pending.size() != 0 && ($urandom % 4) != 0) begin
        int unsigned pick;
        pick = $urandom % pending.size();
        if (pending[pick].due <= cycle) begin
          dat_pend_t entry;
          logic [LineW-1:0] line;
          entry = pending[pick];
          pending.delete(pick);
          line = line_data(entry.laddr);
          dati_valid <= 1'b1;
          dati_hdr <= '{
              rsvd: '0,
              err: line_err(entry.laddr),
              beat: entry.beat[0],
              txn: TxnW'(entry.txn)
          };
          dati_data <= line[HalfW*entry.beat+:HalfW];
          dati_par <= half_par(entry.laddr, entry.beat);
          dati_perr <= line_perr(entry.laddr);
          if (!pending_has(entry.txn)) begin
            txn_busy[entry.txn] = 1'b0;
          end
        end
      end
    end
  end

  function automatic logic pending_has(input int unsigned txn);
    foreach (pending[i]) begin
      if (pending[i].txn == txn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // R CHECKER
  int unsigned r_ready_pct = 85;
  logic [NumPorts-1:0] mid_piece = '0;
  logic [AxiIdW-1:0] mid_id[NumPorts];
  int unsigned flips_fired = 0;
  int unsigned flips_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        r_ready[p] <= ($urandom % 100) < r_ready_pct;
        if (r_valid[p] && r_ready[p]) begin
          check_beat(p);
        end
      end
    end
  end

  task automatic check_beat(input int unsigned port);
    exp_beat_t want;
    int unsigned id;
    logic flipped;

    id = int'(r_id[port]);
    seen_beats++;
    if (id >= IdsPerPort || expect_q[port][id].size() == 0) begin
      $error("port %0d: unexpected R beat on ID %0d", port, id);
      errors++;
      return;
    end
    if (mid_piece[port] && r_id[port] != mid_id[port]) begin
      $error("port %0d: ID %0d interleaved inside a piece of ID %0d", port, id, mid_id[port]);
      errors++;
    end
    want = expect_q[port][id].pop_front();
    mid_piece[port] = !want.piece_end;
    mid_id[port] = r_id[port];

    // An injected flip shows as one wrong bit with SLVERR on a row read.
    flipped = want.maybe_flip && (flips_seen < flips_fired) && (r_resp[port] == AXI_RESP_SLVERR) &&
        ($countones({r_data[port] ^ want.data, r_par[port] ^ want.par}) == 1) &&
        (want.resp == AXI_RESP_OKAY);
    if (flipped) begin
      flips_seen++;
    end else if (r_data[port] !== want.data || r_par[port] !== want.par ||
                 r_resp[port] !== want.resp) begin
      $error("port %0d ID %0d: data %s, par %h want %h, resp %0d want %0d", port, id,
             (r_data[port] === want.data) ? "ok" : "wrong", r_par[port], want.par, r_resp[port],
             want.resp);
      errors++;
    end
    if (r_last[port] !== want.last || r_upper[port] !== want.upper) begin
      $error("port %0d ID %0d: last %b want %b, upper %b want %b", port, id, r_last[port],
             want.last, r_upper[port], want.upper);
      errors++;
    end
  endtask

  // FAULT MONITOR
  int unsigned rob_faults = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (inj_fire) begin
        flips_fired++;
      end
      if (fault[0].valid) begin
        if (fault[0].code != FC_ROB_PAR) begin
          $error("fault 0 carries code %0d", fault[0].code);
          errors++;
        end
        rob_faults++;
      end
      if (fault[1].valid) begin
        $error("unexpected fault %0d on tracker %0d", fault[1].code, fault[1].index);
        errors++;
      end
    end
  end

  // THROUGHPUT PROBE
  int unsigned busy_cycles = 0;
  int unsigned beat_cycles = 0;

  // SEQUENCE
  initial begin
    int unsigned wait_cycles;

    rline = '0;
    dati_hdr = '0;
    dati_data = '0;
    dati_par = '0;
    dati_perr = 1'b0;
    flush = 1'b0;
    flush_force = 1'b0;
    tick = 1'b0;
    timeout_limit = 8'd255;
    inj = '0;

    make_bursts();
    $display("tb_rd: %0d pieces, %0d beats, %0d ports", pieces.size(), total_beats, NumPorts);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait_cycles = 0;
    while ((seen_beats < total_beats || pieces.size() != 0) && wait_cycles < TimeoutCycles) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (10) @(posedge clk);

    if (seen_beats != total_beats) begin
      $error("saw %0d of %0d beats", seen_beats, total_beats);
      errors++;
    end
    if (port_idle != '1) begin
      $error("ports not idle at the end: %b", port_idle);
      errors++;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned i = 0; i < IdsPerPort; i++) begin
        if (expect_q[p][i].size() != 0) begin
          $error("port %0d ID %0d: %0d beats never returned", p, i, expect_q[p][i].size());
          errors++;
        end
      end
    end

    if (errors == 0) begin
      $display("tb_rd: PASS (%0d beats)", seen_beats);
    end else begin
      $display("tb_rd: FAIL (%0d errors)", errors);
    end
    $finish;
  end

endmodule
