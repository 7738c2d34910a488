// Port arbiter against its weights and caps, with the engines and the pins modelled here.
module tb_port_arb;
  import ckb_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned SliceDepth = 2;  // beats between the engine and the R pins

  logic clk;
  logic rst_ni;
  int   errors;
  int   now;

  initial begin
    clk = 1'b0;
    rst_ni = 1'b1;
    now = 0;
  end

  // Reset is asserted with an edge at the start, so a random start state is cleared at once.
  initial #1 rst_ni = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT
  ckb_qos_t [NumPorts-1:0] qos;
  logic flush;
  logic [NumPorts-1:0] fe_wline_valid;
  logic [NumPorts-1:0] fe_wline_ready;
  ckb_wline_t [NumPorts-1:0] fe_wline;
  logic wline_valid;
  logic wline_ready;
  ckb_wline_t wline;
  logic [NumPorts-1:0] wr_trk_skip;
  logic [NumPorts-1:0] wr_trk_free;
  logic [NumPorts-1:0] b_done;
  logic [NumPorts-1:0] fe_rline_valid;
  logic [NumPorts-1:0] fe_rline_ready;
  ckb_rline_t [NumPorts-1:0] fe_rline;
  logic rline_valid;
  logic rline_ready;
  ckb_rline_t rline;
  logic [NumPorts-1:0] r_take;
  logic [NumPorts-1:0] r_take_end;
  logic [NumPorts-1:0] r_done;
  logic [NumPorts-1:0] r_done_last;

  ckb_port_arb #(
      .NumPorts(NumPorts)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .qos_i           (qos),
      .flush_i         (flush),
      .fe_wline_valid_i(fe_wline_valid),
      .fe_wline_ready_o(fe_wline_ready),
      .fe_wline_i      (fe_wline),
      .wline_valid_o   (wline_valid),
      .wline_ready_i   (wline_ready),
      .wline_o         (wline),
      .wr_trk_skip_i   (wr_trk_skip),
      .wr_trk_free_i   (wr_trk_free),
      .b_done_i        (b_done),
      .fe_rline_valid_i(fe_rline_valid),
      .fe_rline_ready_o(fe_rline_ready),
      .fe_rline_i      (fe_rline),
      .rline_valid_o   (rline_valid),
      .rline_ready_i   (rline_ready),
      .rline_o         (rline),
      .r_take_i        (r_take),
      .r_take_end_i    (r_take_end),
      .r_done_i        (r_done),
      .r_done_last_i   (r_done_last)
  );

  // TRAFFIC SETTINGS OF THE CURRENT PHASE
  int source_rate;  // percent of cycles a source offers a new entry
  int sink_rate;  // percent of cycles an engine takes an entry
  int life_min, life_max;  // cycles a tracker lives
  int alloc_rate;  // percent of write entries that take a tracker
  int resp_max;  // largest delay of a B or of read data
  int pin_rate[NumPorts];  // percent of cycles BREADY and RREADY are high
  logic [NumPorts-1:0] b_hold;
  logic [NumPorts-1:0] r_hold;
  logic check_work;  // engines always ready, so an eligible port must be granted

  // STIMULUS QUEUES
  ckb_wline_t wr_src[NumPorts][$];
  ckb_wline_t wr_exp[NumPorts][$];
  ckb_rline_t rd_src[NumPorts][$];
  ckb_rline_t rd_exp[NumPorts][$];
  int seq_id[NumPorts];

  function automatic int pct(int rate);
    return ($urandom_range(99) < rate) ? 1 : 0;
  endfunction

  function automatic int rand_between(int low, int high);
    return low + $urandom_range(high - low);
  endfunction

  task automatic add_write_bursts(int port, int bursts, int max_lines);
    for (int b = 0; b < bursts; b++) begin
      int lines;
      lines = rand_between(1, max_lines);
      for (int l = 0; l < lines; l++) begin
        ckb_wline_t entry;
        entry = '0;
        entry.kind = ckb_wline_kind_e
            '($urandom_range(9) < 8 ? WL_WRITE : ($urandom_range(1) ? WL_NULL : WL_DROP));
        entry.first = (l == 0);
        entry.last = (l == lines - 1);
        entry.port = PortW'(port);
        entry.id = AxiIdW'($urandom_range(15));
        entry.laddr = LineAddrW'(seq_id[port]);  // unique per port, so order is visible
        entry.mask = {$urandom, $urandom};
        entry.data[31:0] = $urandom;
        seq_id[port]++;
        wr_src[port].push_back(entry);
      end
    end
  endtask

  task automatic add_read_bursts(int port, int bursts, int max_pieces);
    for (int b = 0; b < bursts; b++) begin
      int pieces;
      pieces = rand_between(1, max_pieces);
      for (int k = 0; k < pieces; k++) begin
        ckb_rline_t piece;
        piece = '0;
        piece.err = ($urandom_range(9) == 0);
        piece.first = (k == 0);
        piece.last = (k == pieces - 1);
        piece.port = PortW'(port);
        piece.id = AxiIdW'($urandom_range(15));
        piece.laddr = LineAddrW'(seq_id[port]);
        piece.nbeats = 7'(rand_between(1, 4));
        seq_id[port]++;
        rd_src[port].push_back(piece);
      end
    end
  endtask

  // FRONT-END SOURCES
  // Drive on the falling edge, sample on the rising one; an offer is held until taken.
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!fe_wline_valid[p] && wr_src[p].size() != 0 && pct(source_rate)) begin
        fe_wline_valid[p] <= 1'b1;
        fe_wline[p] <= wr_src[p].pop_front();
      end
      if (!fe_rline_valid[p] && rd_src[p].size() != 0 && pct(source_rate)) begin
        fe_rline_valid[p] <= 1'b1;
        fe_rline[p] <= rd_src[p].pop_front();
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (fe_wline_valid[p] && fe_wline_ready[p]) begin
        wr_exp[p].push_back(fe_wline[p]);
        fe_wline_valid[p] <= 1'b0;
      end
      if (fe_rline_valid[p] && fe_rline_ready[p]) begin
        rd_exp[p].push_back(fe_rline[p]);
        fe_rline_valid[p] <= 1'b0;
      end
    end
  end

  // ENGINE MODELS
  int skip_due[NumPorts][$];
  int free_due[NumPorts][$];
  int b_due[NumPorts][$];
  typedef struct {
    int   due;
    logic piece_end;
    logic burst_last;
  } beat_t;
  beat_t beat_q [NumPorts][$];
  beat_t slice_q[NumPorts][$];

  always @(negedge clk) begin
    wline_ready <= check_work || pct(sink_rate);
    rline_ready <= check_work || pct(sink_rate);
  end

  always @(posedge clk) begin
    if (wline_valid && wline_ready) begin
      int p;
      p = int'(wline.port);
      if (wr_exp[p].size() == 0) begin
        $error("write entry of port %0d that no front end offered", p);
        errors++;
      end else begin
        ckb_wline_t expect_entry;
        expect_entry = wr_exp[p].pop_front();
        if (wline != expect_entry) begin
          $error("port %0d write entry out of order: laddr %0d, expected %0d", p, wline.laddr,
                 expect_entry.laddr);
          errors++;
        end
      end
      if (wline.kind == WL_WRITE && pct(alloc_rate)) begin
        free_due[p].push_back(now + rand_between(life_min, life_max));
      end else begin
        skip_due[p].push_back(now + rand_between(1, 3));
      end
      if (wline.last) begin
        b_due[p].push_back(now + rand_between(1, resp_max));
      end
    end
    if (rline_valid && rline_ready) begin
      int p;
      int due;
      p = int'(rline.port);
      if (rd_exp[p].size() == 0) begin
        $error("read piece of port %0d that no front end offered", p);
        errors++;
      end else begin
        ckb_rline_t expect_piece;
        expect_piece = rd_exp[p].pop_front();
        if (rline != expect_piece) begin
          $error("port %0d read piece out of order: laddr %0d, expected %0d", p, rline.laddr,
                 expect_piece.laddr);
          errors++;
        end
      end
      due = now + rand_between(1, resp_max);
      for (int k = 0; k < int'(rline.nbeats); k++) begin
        beat_t beat;
        beat.due = due;
        beat.piece_end = (k == int'(rline.nbeats) - 1);
        beat.burst_last = beat.piece_end && rline.last;
        beat_q[p].push_back(beat);
      end
    end
  end

  // Events due by now, at most one of a kind per port and cycle
  function automatic logic take_due(ref int due[$], input int at);
    foreach (due[i]) begin
      if (due[i] <= at) begin
        due.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic [NumPorts-1:0] b_pending;

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      logic pin_ready;
      wr_trk_skip[p] <= take_due(skip_due[p], now);
      wr_trk_free[p] <= take_due(free_due[p], now);

      // B waits at the pins until BREADY
      pin_ready = !b_hold[p] && pct(pin_rate[p]);
      if (!b_pending[p] && b_due[p].size() != 0 && b_due[p][0] <= now) begin
        void'(b_due[p].pop_front());
        b_pending[p] = 1'b1;
      end
      b_done[p] <= b_pending[p] && pin_ready;
      if (b_pending[p] && pin_ready) begin
        b_pending[p] = 1'b0;
      end
    end
  end

  // R beats through the port's slice to the pins. A beat leaves no earlier than the cycle after it
  // entered, and the slice holds two.
  logic [NumPorts-1:0] r_done_end;

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      r_done[p] <= 1'b0;
      r_done_last[p] <= 1'b0;
      r_done_end[p] <= 1'b0;
      if (slice_q[p].size() != 0 && slice_q[p][0].due < now && !r_hold[p] && pct(pin_rate[p])) begin
        beat_t beat;
        beat = slice_q[p].pop_front();
        r_done[p] <= 1'b1;
        r_done_last[p] <= beat.burst_last;
        r_done_end[p] <= beat.piece_end;
      end
      r_take[p] <= 1'b0;
      r_take_end[p] <= 1'b0;
      if (slice_q[p].size() < SliceDepth && beat_q[p].size() != 0 && beat_q[p][0].due <= now) begin
        beat_t beat;
        beat = beat_q[p].pop_front();
        beat.due = now;
        r_take[p] <= 1'b1;
        r_take_end[p] <= beat.piece_end;
        slice_q[p].push_back(beat);
      end
    end
  end

  // CAP ACCOUNTING OF THE TESTBENCH
  int wr_entries[NumPorts];
  int wr_bursts[NumPorts];
  int rd_pieces[NumPorts];
  int rd_bursts[NumPorts];
  int wr_grants[NumPorts];
  int rd_grants[NumPorts];
  int capped_seen;
  int wr_seq[$];
  int rd_seq[$];
  logic record;

  // During a flush a cap of 0 counts as 1
  function automatic int cap_of(int value);
    return (flush && value == 0) ? 1 : value;
  endfunction

  function automatic logic wr_eligible(int p);
    return fe_wline_valid[p] && (wr_entries[p] < cap_of(int'(qos[p].wr_trk_cap))) &&
        (!fe_wline[p].first || (wr_bursts[p] < cap_of(int'(qos[p].wr_slot_cap))));
  endfunction

  function automatic logic rd_eligible(int p);
    return fe_rline_valid[p] && (rd_pieces[p] < cap_of(int'(qos[p].rd_trk_cap))) &&
        (!fe_rline[p].first || (rd_bursts[p] < cap_of(int'(qos[p].rd_slot_cap))));
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      logic any_wr, any_rd;
      any_wr = 1'b0;
      any_rd = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        any_wr |= wr_eligible(p);
        any_rd |= rd_eligible(p);
        if (fe_wline_ready[p] && !wr_eligible(p)) begin
          $error("port %0d write entry taken over its caps (%0d entries, %0d bursts)", p,
                 wr_entries[p], wr_bursts[p]);
          errors++;
        end
        if (fe_rline_ready[p] && !rd_eligible(p)) begin
          $error("port %0d read piece taken over its caps (%0d pieces, %0d bursts)", p,
                 rd_pieces[p], rd_bursts[p]);
          errors++;
        end
        if ((fe_wline_valid[p] && !wr_eligible(p)) || (fe_rline_valid[p] && !rd_eligible(p))) begin
          capped_seen++;
        end
      end
      if (check_work && any_wr && (fe_wline_ready == '0)) begin
        $error("a port is eligible for the write engine and none is granted");
        errors++;
      end
      if (check_work && any_rd && (fe_rline_ready == '0)) begin
        $error("a port is eligible for the read engine and none is granted");
        errors++;
      end

      for (int p = 0; p < NumPorts; p++) begin
        logic wr_take, rd_take;
        logic piece_left;
        wr_take = fe_wline_valid[p] && fe_wline_ready[p];
        rd_take = fe_rline_valid[p] && fe_rline_ready[p];
        piece_left = r_done[p] && r_done_end[p];
        wr_entries[p] <= wr_entries[p] + int'(wr_take) - int'(wr_trk_skip[p]) -
            int'(wr_trk_free[p]);
        wr_bursts[p] <= wr_bursts[p] + int'(wr_take && fe_wline[p].first) - int'(b_done[p]);
        rd_pieces[p] <= rd_pieces[p] + int'(rd_take) - int'(piece_left);
        rd_bursts[p] <= rd_bursts[p] + int'(rd_take && fe_rline[p].first) -
            int'(r_done[p] && r_done_last[p]);
        if (wr_take) begin
          wr_grants[p]++;
          if (record) wr_seq.push_back(p);
        end
        if (rd_take) begin
          rd_grants[p]++;
          if (record) rd_seq.push_back(p);
        end
      end
    end
  end

  // PHASES
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_qos(int p, int weight, int wr_trk, int rd_trk, int wr_slot, int rd_slot);
    qos[p].weight = 4'(weight);
    qos[p].wr_trk_cap = TrkW'(wr_trk);
    qos[p].rd_trk_cap = TrkW'(rd_trk);
    qos[p].wr_slot_cap = WrSlotW'(wr_slot);
    qos[p].rd_slot_cap = (RdSlotW + 1)'(rd_slot);
  endtask

  function automatic logic all_drained();
    for (int p = 0; p < NumPorts; p++) begin
      if (wr_src[p].size() != 0 || rd_src[p].size() != 0 || fe_wline_valid[p] ||
          fe_rline_valid[p] || wr_exp[p].size() != 0 || rd_exp[p].size() != 0 ||
          wr_entries[p] != 0 || wr_bursts[p] != 0 || rd_pieces[p] != 0 || rd_bursts[p] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string what);
    int waited;
    waited = 0;
    b_hold = '0;
    r_hold = '0;
    while (!all_drained()) begin
      cycles(1);
      waited++;
      if (waited > 50000) begin
        for (int p = 0; p < NumPorts; p++) begin
          $display("port %0d: src %0d/%0d valid %b/%b exp %0d/%0d counts %0d %0d %0d %0d", p,
                   wr_src[p].size(), rd_src[p].size(), fe_wline_valid[p], fe_rline_valid[p],
                   wr_exp[p].size(), rd_exp[p].size(), wr_entries[p], wr_bursts[p], rd_pieces[p],
                   rd_bursts[p]);
        end
        $error("%s: traffic not drained", what);
        errors++;
        break;
      end
    end
    cycles(4);
  endtask

  task automatic clear_grants();
    for (int p = 0; p < NumPorts; p++) begin
      wr_grants[p] = 0;
      rd_grants[p] = 0;
    end
    wr_seq.delete();
    rd_seq.delete();
  endtask

  // In every run of sum-of-weights grants while all ports request, each port takes its weight.
  task automatic check_shares(string what, int weights[NumPorts], ref int seq[$]);
    int total, skip;
    total = 0;
    for (int p = 0; p < NumPorts; p++) total += (weights[p] == 0) ? 1 : weights[p];
    skip = total;  // the turn that was running when the phase began
    if (seq.size() < skip + 20 * total) begin
      $error("%s: only %0d grants recorded", what, seq.size());
      errors++;
      return;
    end
    for (int start = skip; start + total <= seq.size(); start++) begin
      int count[NumPorts];
      for (int p = 0; p < NumPorts; p++) count[p] = 0;
      for (int k = start; k < start + total; k++) count[seq[k]]++;
      for (int p = 0; p < NumPorts; p++) begin
        int want;
        want = (weights[p] == 0) ? 1 : weights[p];
        if (count[p] != want) begin
          $error("%s: port %0d took %0d of %0d grants from grant %0d, weight gives %0d", what, p,
                 count[p], total, start, want);
          errors++;
          return;
        end
      end
    end
  endtask

  task automatic weights_phase(string what, int weights[NumPorts]);
    for (int p = 0; p < NumPorts; p++) set_qos(p, weights[p], 63, 63, 127, 127);
    source_rate = 100;
    sink_rate = 100;
    check_work = 1'b1;
    life_min = 1;
    life_max = 4;
    alloc_rate = 70;
    resp_max = 4;
    for (int p = 0; p < NumPorts; p++) begin
      pin_rate[p] = 100;
      add_write_bursts(p, 300, 3);
      add_read_bursts(p, 300, 3);
    end
    cycles(20);
    clear_grants();
    record = 1'b1;
    cycles(800);
    record = 1'b0;
    check_shares({what, " write"}, weights, wr_seq);
    check_shares({what, " read"}, weights, rd_seq);
    check_work = 1'b0;
    drain(what);
  endtask

  // One port's master holds BREADY or RREADY low; the other ports must keep their share.
  function automatic logic port_drained(int p);
    return wr_src[p].size() == 0 && rd_src[p].size() == 0 && !fe_wline_valid[p] &&
        !fe_rline_valid[p] && wr_entries[p] == 0 && wr_bursts[p] == 0 && rd_pieces[p] == 0 &&
        rd_bursts[p] == 0;
  endfunction

  // One port's master holds BREADY or RREADY low; every other port must still finish its traffic.
  task automatic held_port_phase(string what, logic hold_b, logic hold_r);
    int   waited;
    logic others_done;
    for (int p = 0; p < NumPorts; p++) set_qos(p, 1, 12, 12, 24, 16);
    source_rate = 80;
    sink_rate = 70;
    check_work = 1'b0;
    life_min = 5;
    life_max = 60;
    alloc_rate = 80;
    resp_max = 40;
    b_hold[0] = hold_b;
    r_hold[0] = hold_r;
    for (int p = 0; p < NumPorts; p++) begin
      pin_rate[p] = 70;
      add_write_bursts(p, 150, 3);
      add_read_bursts(p, 150, 3);
    end
    waited = 0;
    do begin
      cycles(1);
      waited++;
      others_done = 1'b1;
      for (int p = 1; p < NumPorts; p++) others_done &= port_drained(p);
    end while (!others_done && waited < 20000);
    if (!others_done) begin
      $error("%s: the other ports did not finish while port 0 was held", what);
      errors++;
    end
    if (hold_b && wr_bursts[0] != 24) begin
      $error("%s: port 0 holds %0d write bursts, its cap is 24", what, wr_bursts[0]);
      errors++;
    end
    if (hold_r && rd_bursts[0] != 16 && rd_pieces[0] != 12) begin
      $error("%s: port 0 holds %0d read bursts and %0d pieces, caps 16 and 12", what, rd_bursts[0],
             rd_pieces[0]);
      errors++;
    end
    drain(what);
  endtask

  task automatic random_phase(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int p = 0; p < NumPorts; p++) begin
        set_qos(p, $urandom_range(15), rand_between(1, 16), rand_between(1, 16), rand_between(1, 30
                ), rand_between(1, 20));
        pin_rate[p] = rand_between(20, 100);
        add_write_bursts(p, rand_between(20, 80), 4);
        add_read_bursts(p, rand_between(20, 80), 4);
      end
      source_rate = rand_between(20, 100);
      sink_rate = rand_between(20, 100);
      check_work = ($urandom_range(3) == 0);
      life_min = rand_between(1, 10);
      life_max = life_min + rand_between(0, 80);
      alloc_rate = rand_between(0, 100);
      resp_max = rand_between(1, 60);
      b_hold = NumPorts'($urandom_range(15)) & {NumPorts{$urandom_range(3) == 0}};
      r_hold = NumPorts'($urandom_range(15)) & {NumPorts{$urandom_range(3) == 0}};
      cycles(rand_between(200, 2000));
      drain("random");
    end
  endtask

  // One cap of the last port is 0, so its entries of that kind wait. They must move once the
  // flush begins, and the other ports must run throughout.
  task automatic zero_cap_phase(string what, int which);
    int held;
    int caps [4];
    held = NumPorts - 1;
    for (int p = 0; p < NumPorts; p++) set_qos(p, 1, 12, 12, 24, 16);
    caps = '{12, 12, 24, 16};
    caps[which] = 0;
    set_qos(held, 2, caps[0], caps[1], caps[2], caps[3]);
    source_rate = 80;
    sink_rate = 70;
    check_work = 1'b0;
    life_min = 1;
    life_max = 20;
    alloc_rate = 80;
    resp_max = 20;
    for (int p = 0; p < NumPorts; p++) begin
      pin_rate[p] = 70;
      add_write_bursts(p, 20, 3);
      add_read_bursts(p, 20, 3);
    end
    cycles(1500);
    if ((which == 0 || which == 2) && wr_grants[held] != 0) begin
      $error("%s: %0d write entries of a port with a write cap of 0 were taken", what,
             wr_grants[held]);
      errors++;
    end
    if ((which == 1 || which == 3) && rd_grants[held] != 0) begin
      $error("%s: %0d read pieces of a port with a read cap of 0 were taken", what,
             rd_grants[held]);
      errors++;
    end
    for (int p = 0; p < held; p++) begin
      if (!port_drained(p)) begin
        $error("%s: port %0d did not finish beside the capped port", what, p);
        errors++;
      end
    end
    @(negedge clk);
    flush = 1'b1;
    drain(what);
    @(negedge clk);
    flush = 1'b0;
    clear_grants();
  endtask

  initial begin
    int weights_a[NumPorts];
    int weights_b[NumPorts];
    errors = 0;
    capped_seen = 0;
    record = 1'b0;
    flush = 1'b0;
    check_work = 1'b0;
    b_hold = '0;
    r_hold = '0;
    b_pending = '0;
    r_done_end = '0;
    fe_wline_valid = '0;
    fe_rline_valid = '0;
    fe_wline = '0;
    fe_rline = '0;
    wr_trk_skip = '0;
    wr_trk_free = '0;
    b_done = '0;
    r_take = '0;
    r_take_end = '0;
    r_done = '0;
    r_done_last = '0;
    wline_ready = 1'b0;
    rline_ready = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      seq_id[p] = 0;
      wr_entries[p] = 0;
      wr_bursts[p] = 0;
      rd_pieces[p] = 0;
      rd_bursts[p] = 0;
      pin_rate[p] = 100;
      set_qos(p, 1, 12, 12, 24, 16);
    end

    cycles(4);
    @(negedge clk);
    rst_ni = 1'b1;
    cycles(2);

    weights_a = '{3, 1, 2, 4};
    weights_phase("weights 3 1 2 4", weights_a);
    weights_b = '{0, 2, 0, 1};
    weights_phase("weights 0 2 0 1", weights_b);
    held_port_phase("BREADY held", 1'b1, 1'b0);
    held_port_phase("RREADY held", 1'b0, 1'b1);
    random_phase(24);
    clear_grants();
    zero_cap_phase("zero write tracker cap then flush", 0);
    zero_cap_phase("zero read tracker cap then flush", 1);
    zero_cap_phase("zero write burst slot cap then flush", 2);
    zero_cap_phase("zero read burst slot cap then flush", 3);
    if (capped_seen == 0) begin
      $error("no port was ever held back by a cap");
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "port_arb: FAIL, %0d errors", errors);
    end
    $display("port_arb: PASS, %0d cycles, %0d capped port cycles", now, capped_seen);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "port_arb: FAIL, time-out");
  end

endmodule
