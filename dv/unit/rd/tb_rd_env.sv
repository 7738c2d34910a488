// Read engine of one variant with its stimulus, out-of-order data responder and checks.
module tb_rd_env
  import ckb_pkg::*;
#(
    parameter int unsigned NumPorts  = 1,
    parameter int unsigned NumBursts = 1500,
    parameter int unsigned MaxDelay  = 40
) (
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned NumTrk = NumRdTrk;
  localparam int unsigned IdsPerPort = (NumPorts == 1) ? 64 : 16;
  localparam int unsigned DrainCycles = 400000;
  localparam int unsigned RowBitsUsed = HalfW + HalfBytes;
  localparam int unsigned RateSlack = 2;  // cycles of pipeline start
  localparam int unsigned HeldBit = LineAddrW - 1;  // lines the responder holds back

  typedef enum int unsigned {
    SHAPE_RANDOM,
    SHAPE_LINE,    // two 32-byte beats
    SHAPE_ONE,     // one 32-byte beat
    SHAPE_HALF,    // four 16-byte beats
    SHAPE_NARROW   // sixteen 4-byte beats
  } shape_e;

  typedef struct {
    logic [HalfW-1:0]     data;
    logic [HalfBytes-1:0] par;
    ckb_resp_e            resp;
    logic                 last;
    logic                 upper;
    logic                 piece_end;
    logic                 maybe_flip;  // ROB row read that an injection may hit
    logic                 may_end;     // a forced end may answer the piece instead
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
  logic                         link_up;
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
      .link_up_i      (link_up),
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
                            input logic last, input logic err, input ckb_resp_e err_resp,
                            input shape_e shape, input logic held);
    ckb_rline_t piece;
    int unsigned size;
    int unsigned offset;
    int unsigned fit;
    int unsigned addr;
    logic zero;
    logic [LineW-1:0] line;

    piece = '0;
    piece.err = err;
    piece.resp = err ? err_resp : AXI_RESP_OKAY;
    piece.first = first;
    piece.last = last;
    piece.port = PortW'(port);
    piece.id = AxiIdW'(id);
    piece.laddr = LineAddrW'(rand_range(0, 255)) | (LineAddrW'($urandom) << 20);
    piece.laddr[HeldBit] = held;
    piece.apar = odd_par_addr({piece.laddr, 6'b0});
    piece.fixed = 1'b0;

    case (shape)
      SHAPE_LINE: begin
        size = 5;
        offset = 0;
        piece.nbeats = 7'd2;
      end
      SHAPE_ONE: begin
        size = 5;
        offset = 32 * rand_range(0, 1);
        piece.nbeats = 7'd1;
      end
      SHAPE_HALF: begin
        size = 4;
        offset = 0;
        piece.nbeats = 7'd4;
      end
      SHAPE_NARROW: begin
        size = 2;
        offset = 0;
        piece.nbeats = 7'd16;
      end
      default: begin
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
    endcase
    piece.size = 3'(size);
    piece.offset = LineOffW'(offset);

    // Beat k of a piece sits at align(offset, size) + k * 2^size, beat 0 at offset.
    line = line_data(piece.laddr);
    zero = err || held;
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
      beat.maybe_flip = !zero;
      beat.may_end = force_window && !zero;
      if (zero) begin
        beat.data = '0;
        beat.par  = '1;
        beat.resp = err ? err_resp : AXI_RESP_SLVERR;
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

  task automatic make_bursts(input int unsigned count, input shape_e shape,
                             input int unsigned id_span, input int unsigned err_pct,
                             input logic held);
    for (int unsigned b = 0; b < count; b++) begin
      int unsigned port;
      int unsigned id;
      int unsigned length;
      logic err;
      ckb_resp_e err_resp;

      port = rand_range(0, NumPorts - 1);
      id = rand_range(0, id_span - 1);
      length = (shape == SHAPE_RANDOM) ? rand_range(1, 4) : 1;
      err = (rand_range(0, 99) < err_pct);
      err_resp = ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      for (int unsigned i = 0; i < length; i++) begin
        make_piece(port, id, i == 0, i == length - 1, err, err_resp, shape, held);
      end
    end
  endtask

  // PIECE DRIVER
  int unsigned pieces_taken = 0;

  always @(posedge clk) begin
    if (rline_valid && rline_ready) begin
      pieces_taken++;
    end
    if (!rst_n) begin
      rline_valid <= 1'b0;
    end else if (!rline_valid || rline_ready) begin
      if (pieces.size() != 0 && ($urandom % 8) != 0) begin
        rline <= pieces.pop_front();
        rline_valid <= 1'b1;
      end else begin
        rline_valid <= 1'b0;
      end
    end
  end

  // FABRIC RESPONDER
  dat_pend_t pending[$];
  dat_pend_t held_q[$];
  logic [NumTrk-1:0] txn_busy = '0;
  int unsigned acq_ready_pct = 80;
  int acq_budget = -1;  // read-onces still accepted, or no limit
  int unsigned acq_count = 0;
  ckb_dat_hdr_t stray_q[$];  // beats for no read-once
  logic dat_hold = 1'b0;

  function automatic logic pending_has(input int unsigned txn);
    foreach (pending[i]) begin
      if (pending[i].txn == txn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_ready  <= 1'b0;
      dati_valid <= 1'b0;
    end else begin
      if (acq_valid && acq_ready) begin
        dat_pend_t entry;
        acq_count++;
        if (acq_budget > 0) begin
          acq_budget--;
        end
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
          // A held line may still deliver its first beat, so forced ends meet half lines.
          if (entry.laddr[HeldBit] && !(beat == 0 && entry.laddr[0])) begin
            held_q.push_back(entry);
          end else begin
            pending.push_back(entry);
          end
        end
      end

      acq_ready  <= (($urandom % 100) < acq_ready_pct) && (acq_budget != 0);

      dati_valid <= 1'b0;
      if (stray_q.size() != 0) begin
        dati_valid <= 1'b1;
        dati_hdr   <= stray_q.pop_front();
        dati_perr  <= 1'b0;
      end else if (pending.size() != 0 && ($urandom % 4) != 0 && !dat_hold) begin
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

  // R CHECKER
  int unsigned r_ready_pct = 85;
  logic [NumPorts-1:0] r_stalled = '0;
  logic [NumPorts-1:0] mid_piece = '0;
  logic [NumPorts-1:0] piece_ended = '0;
  int unsigned forced_pieces = 0;
  logic force_window = 1'b0;
  logic [AxiIdW-1:0] mid_id[NumPorts];
  int unsigned flips_fired = 0;
  int unsigned flips_seen = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned window_beats = 0;
  int unsigned port_beats[NumPorts];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        r_ready[p] <= (($urandom % 100) < r_ready_pct) && !r_stalled[p];
        if (r_valid[p] && port_idle[p]) begin
          $error("port %0d shows idle with an R beat waiting", p);
          errors++;
        end
        if (r_valid[p] && r_ready[p]) begin
          check_beat(p);
          if (window_beats == 0) begin
            first_beat_cycle = cycle;
          end
          last_beat_cycle = cycle;
          window_beats++;
          port_beats[p]++;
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

    // A piece caught by a forced end answers every beat with zero data and SLVERR.
    if (want.may_end) begin
      if (!mid_piece[port]) begin
        piece_ended[port] = (r_data[port] == '0) && (r_par[port] == '1) &&
            (r_resp[port] == AXI_RESP_SLVERR);
        if (piece_ended[port]) begin
          forced_pieces++;
        end
      end
      if (piece_ended[port]) begin
        want.data = '0;
        want.par  = '1;
        want.resp = AXI_RESP_SLVERR;
      end
    end
    mid_piece[port] = !want.piece_end;
    mid_id[port] = r_id[port];

    // An injected flip shows as one wrong bit with SLVERR on a row read.
    flipped = want.maybe_flip && (flips_seen < flips_fired) &&
        (r_resp[port] == AXI_RESP_SLVERR) && (want.resp == AXI_RESP_OKAY) &&
        ($countones({r_data[port] ^ want.data, r_par[port] ^ want.par}) == 1);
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
  int unsigned timeout_faults = 0;
  int unsigned proto_faults = 0;
  logic [NumTrk-1:0] timeout_trk = '0;
  logic [7:0] last_proto_index = '0;
  int unsigned timeout_ticks = 0;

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
        case (fault[1].code)
          FC_TO_RDATA: begin
            timeout_faults++;
            if (ticks_seen != timeout_ticks) begin
              $error("tracker %0d timed out after %0d ticks, want %0d", fault[1].index, ticks_seen,
                     timeout_ticks);
              errors++;
            end
            if (timeout_trk[fault[1].index]) begin
              $error("tracker %0d timed out twice", fault[1].index);
              errors++;
            end
            timeout_trk[fault[1].index] = 1'b1;
          end
          FC_PROTO: begin
            proto_faults++;
            last_proto_index = fault[1].index;
          end
          default: begin
            $error("fault 1 carries code %0d", fault[1].code);
            errors++;
          end
        endcase
      end
    end
  end

  // TICKS
  int unsigned tick_div = 4;
  int unsigned ticks_seen = 0;
  longint unsigned tick_base = 0;

  always @(posedge clk) begin
    if (!rst_n || tick_div == 0) begin
      tick <= 1'b0;
    end else begin
      tick <= ((cycle - tick_base) % tick_div) == (tick_div - 1);
    end
    if (rst_n && tick) begin
      ticks_seen++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > 64'd3_000_000) begin
      $fatal(1, "tb_rd: no end after %0d cycles", cycle);
    end
  end

  // PHASES
  task automatic drain(input string name);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((seen_beats < total_beats || pieces.size() != 0) && wait_cycles < DrainCycles) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (seen_beats != total_beats) begin
      $error("%s: saw %0d of %0d beats", name, seen_beats, total_beats);
      errors++;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned i = 0; i < IdsPerPort; i++) begin
        if (expect_q[p][i].size() != 0) begin
          $error("%s: port %0d ID %0d has %0d beats never returned", name, p, i,
                 expect_q[p][i].size());
          errors++;
          expect_q[p][i].delete();
        end
      end
    end
    if (port_idle != '1) begin
      $error("%s: ports not idle after the drain: %b", name, port_idle);
      errors++;
    end
    seen_beats = total_beats;
    $display("tb_rd: %0d ports: %s done at cycle %0d, %0d errors so far", NumPorts, name, cycle,
             errors);
  endtask

  task automatic check_count(input string name, input int unsigned seen, input int unsigned want);
    if (seen != want) begin
      $error("%s: %0d seen, %0d expected", name, seen, want);
      errors++;
    end
  endtask

  // Beats queue up behind closed R channels, then must leave at the rate that bounds them: one beat
  // per cycle on each port and one reorder buffer read per cycle in all.
  task automatic rate_phase(input string name, input shape_e shape, input int unsigned id_span,
                            input int unsigned count, input int unsigned rows_per_piece);
    int unsigned cycles;
    int unsigned bound;
    r_ready_pct   = 0;
    acq_ready_pct = 100;
    for (int unsigned b = 0; b < count; b++) begin
      make_piece(b % NumPorts, rand_range(0, id_span - 1), 1'b1, 1'b1, 1'b0, AXI_RESP_OKAY, shape,
                 1'b0);
    end
    while (pieces.size() != 0) @(posedge clk);
    repeat (3 * MaxDelay + 50) @(posedge clk);
    window_beats = 0;
    port_beats   = '{default: 0};
    r_ready_pct  = 100;
    drain(name);
    cycles = int'(last_beat_cycle - first_beat_cycle + 1);
    bound  = count * rows_per_piece;
    foreach (port_beats[p]) begin
      if (port_beats[p] > bound) begin
        bound = port_beats[p];
      end
    end
    $display("tb_rd: %0d ports: %s: %0d beats in %0d cycles, bound %0d", NumPorts, name,
             window_beats, cycles, bound);
    if (cycles > bound + RateSlack) begin
      $error("%s: %0d cycles for %0d beats, bound %0d", name, cycles, window_beats, bound);
      errors++;
    end
    r_ready_pct   = 85;
    acq_ready_pct = 80;
  endtask

  task automatic timeout_flush_phase();
    int unsigned held_pieces;
    int unsigned sent;
    // Six held lines, of which the fabric accepts only four read-onces before the flush. Ticks
    // start once every tracker is allocated, so each times out on the tick after the limit.
    timeout_limit = 8'd4;
    tick_div = 0;
    held_pieces = 6;
    timeout_trk = '0;
    acq_budget = 4;
    sent = acq_count;
    for (int unsigned i = 0; i < held_pieces; i++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_RANDOM, 1'b1);
    end
    while (pieces.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    ticks_seen = 0;
    timeout_ticks = timeout_limit;
    tick_base = cycle;
    tick_div = 32;
    repeat (600) @(posedge clk);
    tick_div = 4;
    check_count("read-onces before the flush", acq_count - sent, 4);
    check_count("read data timeouts", timeout_faults, $countones(timeout_trk));
    if (timeout_faults == 0) begin
      $error("no read data timeout reported");
      errors++;
    end
    flush = 1'b1;
    repeat (20) @(posedge clk);
    if (flush_done) begin
      $error("flush done while read data is outstanding");
      errors++;
    end
    // Pieces that arrive during the forced end never reach the fabric.
    flush_force = 1'b1;
    sent = acq_count;
    for (int unsigned i = 0; i < 3; i++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_LINE, 1'b1);
    end
    acq_budget = -1;
    while (pieces.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    flush_force = 1'b0;
    check_count("read-onces during the forced end", acq_count - sent, 0);
    repeat (5) @(posedge clk);
    if (!flush_done) begin
      $error("flush not done after the forced end");
      errors++;
    end
    drain("forced end");
    // Late data of the forced read-onces is dropped without a fault.
    timeout_limit = 8'd255;
    proto_faults  = 0;
    foreach (held_q[i]) begin
      held_q[i].due = cycle;
      pending.push_back(held_q[i]);
    end
    held_q.delete();
    repeat (200) @(posedge clk);
    check_count("faults from late data", proto_faults, 0);
    flush = 1'b0;
    timeout_faults = 0;
  endtask

  task automatic proto_phase();
    proto_faults = 0;
    stray_q.push_back('{rsvd: '0, err: 1'b0, beat: 1'b0, txn: 8'd50});
    stray_q.push_back('{rsvd: '0, err: 1'b0, beat: 1'b1, txn: 8'd7});
    repeat (10) @(posedge clk);
    check_count("protocol faults", proto_faults, 2);
    check_count("protocol fault index", last_proto_index, 7);

    // A beat ahead of its own read-once is refused too, whichever tracker the piece took.
    proto_faults = 0;
    acq_budget   = 0;
    make_piece(0, 0, 1'b1, 1'b1, 1'b0, AXI_RESP_OKAY, SHAPE_LINE, 1'b0);
    while (pieces.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    for (int unsigned t = 0; t < NumTrk; t++) begin
      stray_q.push_back('{rsvd: '0, err: 1'b0, beat: 1'b0, txn: TxnW'(t)});
    end
    repeat (NumTrk + 10) @(posedge clk);
    check_count("protocol faults for early beats", proto_faults, NumTrk);
    acq_budget = -1;
    drain("beats ahead of the read-once");
  endtask

  // Every tracker can hold a read-once again once late beats have drained.
  task automatic capacity_phase();
    int unsigned sent;
    while (pending.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    dat_hold = 1'b1;
    acq_ready_pct = 100;
    sent = acq_count;
    make_bursts(NumTrk + 12, SHAPE_LINE, IdsPerPort, 0, 1'b0);
    repeat (400) @(posedge clk);
    check_count("read-onces in flight at once", acq_count - sent, NumTrk);
    dat_hold = 1'b0;
    acq_ready_pct = 80;
    drain("all trackers in flight");
  endtask

  task automatic inject_phase(input int unsigned bit_index);
    flips_fired = 0;
    flips_seen  = 0;
    rob_faults  = 0;
    inj.point   = INJ_ROB;
    inj.bit_idx = 9'(bit_index);
    inj.armed   = 1'b1;
    make_bursts(100, SHAPE_LINE, IdsPerPort, 0, 1'b0);
    while (flips_fired == 0 && pieces.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    inj.armed = 1'b0;
    drain("injection");
    check_count("injections fired", flips_fired, 1);
    check_count("flipped beats seen", flips_seen, 1);
    check_count("reorder buffer faults", rob_faults, 1);
  endtask

  // Reset in mid-traffic: every output stays quiet, and a piece offered in the first cycle after
  // reset is taken once the engine opens its input.
  task automatic reset_phase();
    make_bursts(NumBursts / 4, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    for (int unsigned i = 0; i < 8; i++) begin
      @(posedge clk);
      if (rline_ready || r_valid != '0 || acq_valid || fault[0].valid || fault[1].valid ||
          inj_fire || flush_done) begin
        $error("output active in reset: ready %b, r valid %b, acq valid %b", rline_ready, r_valid,
               acq_valid);
        errors++;
      end
    end
    pieces.delete();
    pending.delete();
    held_q.delete();
    stray_q.delete();
    txn_busy  = '0;
    mid_piece = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned i = 0; i < IdsPerPort; i++) begin
        expect_q[p][i].delete();
      end
    end
    total_beats = seen_beats;
    make_bursts(NumBursts / 4, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    drain("reset in mid-traffic");
  endtask

  // A stalled R channel holds back only its own port while trackers remain.
  task automatic stall_phase();
    int unsigned wait_cycles;
    int unsigned left;
    r_stalled[0] = 1'b1;
    for (int unsigned b = 0; b < 12; b++) begin
      make_piece(0, rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0, AXI_RESP_OKAY, SHAPE_LINE,
                 1'b0);
    end
    for (int unsigned b = 0; b < 300; b++) begin
      make_piece(rand_range(1, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_RANDOM, 1'b0);
    end
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      left = 0;
      for (int unsigned p = 1; p < NumPorts; p++) begin
        for (int unsigned i = 0; i < IdsPerPort; i++) begin
          left += expect_q[p][i].size();
        end
      end
    end while ((left != 0 || pieces.size() != 0) && wait_cycles < 100000);
    check_count("beats left on the open ports", left, 0);
    repeat (20) @(posedge clk);
    for (int unsigned p = 1; p < NumPorts; p++) begin
      if (port_idle[p] !== 1'b1) begin
        $error("port %0d not idle while only port 0 holds reads", p);
        errors++;
      end
    end
    if (r_valid[0] !== 1'b1 || port_idle[0] !== 1'b0) begin
      $error("stalled port shows no beat or shows idle");
      errors++;
    end
    r_stalled[0] = 1'b0;
    drain("one port stalled");
  endtask

  // A forced end in mid-traffic: pieces still waiting for data end with SLVERR, the rest return
  // their data, late beats are dropped quietly, and full traffic runs again afterwards.
  task automatic force_traffic_phase();
    int unsigned sent;
    force_window  = 1'b1;
    forced_pieces = 0;
    proto_faults  = 0;
    make_bursts(NumBursts / 4, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    repeat (rand_range(200, 400)) @(posedge clk);
    flush = 1'b1;
    repeat (rand_range(0, 30)) @(posedge clk);
    // The engine registers the force, so a read-once may still leave in the cycle it rises.
    flush_force <= 1'b1;
    repeat (2) @(posedge clk);
    sent = acq_count;
    repeat (rand_range(1, 40)) @(posedge clk);
    flush_force <= 1'b0;
    check_count("read-onces during the forced end", acq_count - sent, 0);
    repeat (5) @(posedge clk);
    if (!flush_done && pieces.size() == 0) begin
      $error("flush not done after the forced end in traffic");
      errors++;
    end
    flush = 1'b0;
    drain("forced end in traffic");
    force_window = 1'b0;
    $display("tb_rd: %0d ports: %0d pieces ended by force", NumPorts, forced_pieces);
    make_bursts(NumBursts / 4, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    drain("traffic after the forced end in traffic");
    check_count("faults from late data in traffic", proto_faults, 0);
  endtask

  // Pieces taken in a flush end SLVERR with zero data and send no read-once. Every tracker is
  // first taken by a piece whose R beats are held, so most flush pieces wait for a tracker while
  // the engine already reports the flush done.
  task automatic flush_mark_phase();
    int unsigned sent;
    r_ready_pct = 0;
    make_bursts(NumTrk, SHAPE_LINE, IdsPerPort, 0, 1'b0);
    while (pieces.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
    flush = 1'b1;
    sent  = acq_count;
    for (int unsigned i = 0; i < 24; i++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b1,
                 AXI_RESP_SLVERR, SHAPE_RANDOM, 1'b0);
      pieces[$].err  = 1'b0;
      pieces[$].resp = AXI_RESP_OKAY;
    end
    repeat (40) @(posedge clk);
    if (!flush_done) begin
      $error("flush not done while pieces wait for a tracker behind held R beats");
      errors++;
    end
    r_ready_pct = 85;
    drain("pieces taken in a flush");
    check_count("read-onces in the flush", acq_count - sent, 0);
    flush = 1'b0;
  endtask

  // A burst whose first pieces end SLVERR in a flush keeps ending SLVERR after the flush, while
  // its later pieces wait for trackers behind held R beats. A burst begun after the flush is read.
  task automatic resume_mark_phase();
    int unsigned sent;
    int unsigned taken_before;
    int unsigned taken_in_flush;
    r_ready_pct = 0;
    for (int unsigned b = 0; b < NumTrk - 2; b++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(1, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_LINE, 1'b0);
    end
    while (pieces.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
    flush = 1'b1;
    sent = acq_count;
    taken_before = pieces_taken;
    for (int unsigned i = 0; i < 24; i++) begin
      make_piece(0, 0, i == 0, i == 23, 1'b1, AXI_RESP_SLVERR, SHAPE_LINE, 1'b0);
      pieces[$].err  = 1'b0;
      pieces[$].resp = AXI_RESP_OKAY;
    end
    repeat (40) @(posedge clk);
    flush = 1'b0;
    taken_in_flush = pieces_taken - taken_before;
    if (taken_in_flush == 0 || taken_in_flush >= 24) begin
      $error("%0d of 24 pieces taken in the flush, so the burst does not span its end",
             taken_in_flush);
      errors++;
    end
    repeat (40) @(posedge clk);
    check_count("read-onces of a burst marked in a flush", acq_count - sent, 0);
    make_piece(0, 0, 1'b1, 1'b1, 1'b0, AXI_RESP_OKAY, SHAPE_LINE, 1'b0);
    r_ready_pct = 85;
    drain("burst marked in a flush, taken after it");
    $display("tb_rd: %0d ports: %0d of 24 pieces of the marked burst taken in the flush",
             NumPorts, taken_in_flush);
    check_count("read-onces after the flush", acq_count - sent, 1);
  endtask

  // A lost link ends the trackers at once. Read-onces still queued, and pieces taken after the
  // loss, never reach the fabric, also once the link is back, and the flush is done while the link
  // is down. Every line is held, so each piece expects zero data with SLVERR.
  task automatic link_loss_phase();
    int unsigned sent;
    acq_budget = 2;
    sent = acq_count;
    for (int unsigned i = 0; i < 5; i++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_LINE, 1'b1);
    end
    while (pieces.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    check_count("read-onces before the loss", acq_count - sent, 2);
    sent = acq_count;
    link_up <= 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      make_piece(rand_range(0, NumPorts - 1), rand_range(0, IdsPerPort - 1), 1'b1, 1'b1, 1'b0,
                 AXI_RESP_OKAY, SHAPE_LINE, 1'b1);
    end
    repeat (4) @(posedge clk);
    flush = 1'b1;
    repeat (14) @(posedge clk);
    if (!flush_done) begin
      $error("flush not done while the link is down");
      errors++;
    end
    link_up <= 1'b1;
    acq_budget = -1;
    repeat (40) @(posedge clk);
    check_count("read-onces after the loss", acq_count - sent, 0);
    // the flush limit, which ends them in any case
    flush_force <= 1'b1;
    repeat (10) @(posedge clk);
    drain("pieces of a lost link");
    flush_force <= 1'b0;
    flush = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    done_o = 1'b0;
    rline = '0;
    dati_hdr = '0;
    dati_data = '0;
    dati_par = '0;
    dati_perr = 1'b0;
    flush = 1'b0;
    flush_force = 1'b0;
    link_up = 1'b1;
    timeout_limit = 8'd255;
    inj = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    make_bursts(NumBursts / 4, SHAPE_LINE, IdsPerPort, 0, 1'b0);
    drain("full lines");
    make_bursts(NumBursts, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    drain("random pieces");
    make_bursts(NumBursts / 2, SHAPE_RANDOM, 2, 6, 1'b0);
    drain("random pieces on two IDs");

    if (NumPorts == 1) begin
      rate_phase("rate, lines on one ID", SHAPE_LINE, 1, 40, 2);
      rate_phase("rate, one-beat pieces on one ID", SHAPE_ONE, 1, 40, 1);
      rate_phase("rate, narrow pieces on many IDs", SHAPE_NARROW, IdsPerPort, 40, 2);
    end else begin
      rate_phase("rate, half beats on all ports", SHAPE_HALF, IdsPerPort, 40, 2);
      stall_phase();
    end

    timeout_flush_phase();
    make_bursts(NumBursts / 2, SHAPE_RANDOM, IdsPerPort, 6, 1'b0);
    drain("random pieces after the forced end");
    proto_phase();
    inject_phase(rand_range(0, RowBitsUsed - 1));
    check_count("unexpected timeouts", timeout_faults, 0);
    force_traffic_phase();
    flush_mark_phase();
    resume_mark_phase();
    capacity_phase();
    reset_phase();
    link_loss_phase();

    $display("tb_rd: %0d ports: %0d beats, %0d errors", NumPorts, total_beats, errors);
    done_o = 1'b1;
  end

  assign errors_o = errors;

endmodule
