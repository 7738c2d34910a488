// Self-checking bench for one front-end variant, with its own expected-value model.
module fe_bench
  import ckb_pkg::*;
#(
    parameter int DataW = 256,
    parameter int IdW = 6,
    parameter int PortIdx = 0
) (
    output logic done_o,
    output int   errors_o
);

  localparam int StrbW = DataW / 8;
  localparam int BusLog2 = $clog2(StrbW);
  localparam int Parts = 64 / StrbW;
  localparam int RHdrW = IdW + 5;  // R header bits ahead of the data at the injection point

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls before the first clock edge so every flop sees its edge
  initial begin
    #1 rst_n = 1'b0;
    #2 forever #1 clk = !clk;
  end

  int errors = 0;
  assign errors_o = errors;

  // DUT SIGNALS
  logic awvalid, awready;
  logic [IdW-1:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache, awqos;
  logic [2:0] awprot;
  logic [4:0] awaddr_par, awctl_par;
  logic wvalid, wready;
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb, wdata_par;
  logic wlast;
  logic [StrbW/8-1:0] wstrb_par;
  logic wlast_par;
  logic bvalid, bready;
  logic [IdW-1:0] bid;
  logic [1:0] bresp, bpar;
  logic arvalid, arready;
  logic [IdW-1:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache, arqos;
  logic [2:0] arprot;
  logic [4:0] araddr_par, arctl_par;
  logic rvalid, rready;
  logic [IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [StrbW-1:0] rdata_par;
  logic [1:0] rctl_par;
  ckb_port_cfg_t cfg;
  logic accept_en, safe, idle;
  logic wline_valid, wline_ready;
  ckb_wline_t wline;
  logic rline_valid, rline_ready;
  ckb_rline_t rline;
  logic b_valid, b_ready;
  logic [5:0] b_id;
  ckb_resp_e b_resp;
  logic r_valid, r_ready;
  logic [5:0] r_id;
  logic [255:0] r_data;
  logic [31:0] r_par;
  ckb_resp_e r_resp;
  logic r_last, r_upper;
  ckb_fault_t [5:0] fault;
  ckb_inj_t inj;
  logic inj_fire;

  ckb_fe #(
      .DataW  (DataW),
      .IdW    (IdW),
      .PortIdx(PortIdx)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .awvalid_i    (awvalid),
      .awready_o    (awready),
      .awid_i       (awid),
      .awaddr_i     (awaddr),
      .awlen_i      (awlen),
      .awsize_i     (awsize),
      .awburst_i    (awburst),
      .awlock_i     (awlock),
      .awcache_i    (awcache),
      .awprot_i     (awprot),
      .awqos_i      (awqos),
      .awaddr_par_i (awaddr_par),
      .awctl_par_i  (awctl_par),
      .wvalid_i     (wvalid),
      .wready_o     (wready),
      .wdata_i      (wdata),
      .wstrb_i      (wstrb),
      .wlast_i      (wlast),
      .wdata_par_i  (wdata_par),
      .wstrb_par_i  (wstrb_par),
      .wlast_par_i  (wlast_par),
      .bvalid_o     (bvalid),
      .bready_i     (bready),
      .bid_o        (bid),
      .bresp_o      (bresp),
      .bpar_o       (bpar),
      .arvalid_i    (arvalid),
      .arready_o    (arready),
      .arid_i       (arid),
      .araddr_i     (araddr),
      .arlen_i      (arlen),
      .arsize_i     (arsize),
      .arburst_i    (arburst),
      .arlock_i     (arlock),
      .arcache_i    (arcache),
      .arprot_i     (arprot),
      .arqos_i      (arqos),
      .araddr_par_i (araddr_par),
      .arctl_par_i  (arctl_par),
      .rvalid_o     (rvalid),
      .rready_i     (rready),
      .rid_o        (rid),
      .rdata_o      (rdata),
      .rresp_o      (rresp),
      .rlast_o      (rlast),
      .rdata_par_o  (rdata_par),
      .rctl_par_o   (rctl_par),
      .cfg_i        (cfg),
      .accept_en_i  (accept_en),
      .safe_i       (safe),
      .idle_o       (idle),
      .wline_valid_o(wline_valid),
      .wline_ready_i(wline_ready),
      .wline_o      (wline),
      .rline_valid_o(rline_valid),
      .rline_ready_i(rline_ready),
      .rline_o      (rline),
      .b_valid_i    (b_valid),
      .b_ready_o    (b_ready),
      .b_id_i       (b_id),
      .b_resp_i     (b_resp),
      .r_valid_i    (r_valid),
      .r_ready_o    (r_ready),
      .r_id_i       (r_id),
      .r_data_i     (r_data),
      .r_par_i      (r_par),
      .r_resp_i     (r_resp),
      .r_last_i     (r_last),
      .r_upper_i    (r_upper),
      .fault_o      (fault),
      .inj_i        (inj),
      .inj_yield_i  (1'b0),
      .inj_want_o   (),
      .inj_fire_o   (inj_fire)
  );

  int wrap_lens[4] = '{1, 3, 7, 15};
  logic full_rate = 0;
  longint cycle = 0;
  longint w_first = -1, w_last = -1;
  int   w_beats = 0;
  logic hold_w = 0;
  int   accepts = 0;
  logic b_inj_pending = 0, r_inj_pending = 0;
  int pauses = 0;
  int ar_accepts = 0;
  logic aw_cur_answered, ar_cur_answered;
  logic aw_cur_bad, ar_cur_bad, w_cur_bad;
  longint par_due[3][$];  // handshake cycles of AW, W and AR transfers with a fault
  int late_limit = 8;

  // Every ingress fault must reach its fault output within a few cycles of the handshake
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 3; k++) begin
        if (fault[k].valid) begin
          if (par_due[k].size() == 0) begin
            $error("ingress fault %0d with no faulty transfer", k);
            errors++;
          end else if (cycle - par_due[k].pop_front() > late_limit) begin
            $error("ingress fault %0d late", k);
            errors++;
          end
        end
      end
      if (awvalid && awready && aw_cur_bad) par_due[0].push_back(cycle);
      if (wvalid && wready && w_cur_bad) par_due[1].push_back(cycle);
      if (arvalid && arready && ar_cur_bad) par_due[2].push_back(cycle);
    end
  end
  int aw_answerable = 0, ar_answerable = 0, b_total = 0, rlast_total = 0;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && aw_cur_answered) aw_answerable++;
    if (rst_n && arvalid && arready && ar_cur_answered) ar_answerable++;
    if (rst_n && bvalid && bready) b_total++;
    if (rst_n && rvalid && rready && rlast) rlast_total++;
  end
  logic hold_r = 0;
  logic w_inj_next = 0;
  logic awready_q, wready_q, arready_q;
  logic b_ready_q, r_ready_q;

  // REFERENCE HELPERS
  function automatic bit par8(input bit [7:0] value);
    return ~(^value);
  endfunction

  function automatic bit [StrbW-1:0] par_lanes(input bit [DataW-1:0] data);
    for (int i = 0; i < StrbW; i++) par_lanes[i] = par8(data[8*i+:8]);
  endfunction

  function automatic bit [31:0] par_rows(input bit [255:0] row);
    for (int i = 0; i < 32; i++) par_rows[i] = par8(row[8*i+:8]);
  endfunction

  function automatic bit [4:0] par_addr(input bit [39:0] addr);
    bit [4:0] parity;
    for (int i = 0; i < 5; i++) parity[i] = par8(addr[8*i+:8]);
    return parity;
  endfunction

  // Address of beat n as the AXI protocol defines it
  function automatic bit [39:0] beat_addr(input bit [39:0] start, input int len, input int size,
                                          input int burst, input int n);
    bit [39:0] aligned, lower, total;
    aligned = (start >> size) << size;
    if (burst == 0) return start;
    if (n == 0) return start;
    if (burst == 1) return aligned + 40'(n << size);
    total = 40'((len + 1) << size);
    lower = (start / total) * total;
    begin
      bit [39:0] a;
      a = aligned + 40'(n << size);
      if (a >= lower + total) a = a - total;
      return a;
    end
  endfunction

  typedef struct {
    bit en;
    int size_log2;
    bit [39:0] base;
    bit [39:0] target;
  } win_t;

  win_t win[4];

  // Returns -1 on a miss
  function automatic int win_match(input bit [39:0] addr);
    for (int w = 0; w < 4; w++) begin
      int s;
      s = win[w].size_log2 < 12 ? 12 : (win[w].size_log2 > 40 ? 40 : win[w].size_log2);
      if (win[w].en && ((s == 40) || ((addr >> s) == (win[w].base >> s)))) return w;
    end
    return -1;
  endfunction

  function automatic bit [39:0] translate(input bit [39:0] addr, input int w);
    int s;
    bit [39:0] low;
    if (w < 0) return addr;
    s   = win[w].size_log2 < 12 ? 12 : (win[w].size_log2 > 40 ? 40 : win[w].size_log2);
    low = (s == 40) ? 40'hFF_FFFF_FFFF : ((40'd1 << s) - 1);
    return (addr & low) | (win[w].target & ~low);
  endfunction

  task automatic apply_windows();
    for (int w = 0; w < 4; w++) begin
      cfg.win[w].en = win[w].en;
      cfg.win[w].size_log2 = 6'(win[w].size_log2);
      cfg.win[w].base = win[w].base[39:12];
      cfg.win[w].target = win[w].target[39:12];
    end
  endtask

  // STIMULUS AND EXPECTED QUEUES
  typedef struct {
    bit [IdW-1:0] id;
    bit [39:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [9:0] flip;  // parity bits to flip: [4:0] address, [9:5] control
    bit [39:0] pin_xor;  // address bits the armed injection flips back inside
    bit [7:0] pin_len_xor;  // LEN bits corrupted on the pins, parity kept
  } ax_t;

  typedef struct {
    bit [DataW-1:0] data;
    bit [StrbW-1:0] strb;
    bit last;
    bit flip;  // corrupt one data parity bit
    bit inj;  // the armed injection flips data bit 5 back inside
  } wbeat_t;

  typedef struct {
    bit [IdW-1:0] id;
    bit [1:0] resp;
  } b_t;

  typedef struct {
    bit [IdW-1:0] id;
    bit [255:0] row;
    bit [31:0] row_par;
    bit upper;
    bit [1:0] resp;
    bit last;
  } r_t;

  ax_t aw_q[$], ar_q[$];
  wbeat_t w_q[$];
  ckb_wline_t exp_wl[$];
  ckb_rline_t exp_rl[$];
  b_t b_drive_q[$], b_exp_q[$];
  r_t r_drive_q[$], r_exp_q[$];
  int exp_fault[32];
  int seen_fault[32];
  int wlast_at = -1;  // beat that carries WLAST, or -1 for the last beat
  bit w_broken = 0;  // a WLAST disagreement was seen since reset
  int inj_fires = 0;
  int wl_seen = 0, rl_seen = 0, b_seen = 0, r_seen = 0;
  int ready_pct = 70;
  int b_in_count = 0, b_out_count = 0, b_flip_at = -1;
  int r_in_count = 0, r_out_count = 0, r_flip_at = -1;
  int r_flip_bit = 0;  // R injection bit: ID, response, last, header parity, data, data parity
  bit b_flip_more[int];  // further B transfers flipped by the arm train
  bit b_train = 0, b_train_fired = 0;
  bit r_all_bad = 0;  // every read row leaves with a wrong lane parity
  bit hold_engine = 0;  // B and R wait on the engine side

  always @(posedge clk) begin
    if (rst_n && b_train) begin
      if (b_valid && b_ready && inj.armed && !b_train_fired) begin
        b_flip_more[b_in_count] = 1;
        b_train_fired = 1;
      end else if (!inj.armed) begin
        b_train_fired = 0;
      end
    end
    if (rst_n && b_valid && b_ready) begin
      if (b_inj_pending) begin
        b_flip_at = b_in_count;
        b_inj_pending = 0;
      end
      b_in_count++;
    end
    if (rst_n && r_valid && r_ready) begin
      if (r_inj_pending) begin
        r_flip_at = r_in_count;
        r_inj_pending = 0;
      end
      r_in_count++;
    end
  end

  // Last beat address as the front end walks a burst it does not perform
  function automatic bit [39:0] walk_last(input bit [39:0] start, input ax_t b);
    int size, burst;
    size  = b.size > BusLog2 ? BusLog2 : b.size;
    burst = b.burst;
    if (burst == 3 || (burst == 2 && !(b.len inside {1, 3, 7, 15}))) burst = 1;
    if (burst == 2) start = (start >> size) << size;
    return {start[39:12], 12'(beat_addr({28'd0, start[11:0]}, b.len, size, burst, b.len))};
  endfunction

  // Valid byte lanes of beat n
  function automatic bit [StrbW-1:0] beat_lanes(input ax_t b, input int n);
    bit [39:0] a;
    int lo, hi;
    bit [StrbW-1:0] lanes;
    a = beat_addr(b.addr, b.len, b.size, b.burst, n);
    lo = a % StrbW;
    hi = ((a >> b.size) << b.size) % StrbW + (1 << b.size) - 1;
    lanes = '0;
    for (int j = 0; j < StrbW; j++) lanes[j] = (j >= lo) && (j <= hi);
    return lanes;
  endfunction

  // Expected entries of a write burst; bad_beat < 0 means clean W data
  task automatic expect_write(input ax_t b, input wbeat_t beats[$], input int bad_beat);
    bit addr_bad, ctl_bad, shape_bad;
    int w;
    bit [39:0] x;
    ckb_wline_t e;
    bit [63:0] mask;
    bit [511:0] data;
    bit [63:0] lpar;
    int emitted;
    bit [39:0] a, na;
    bit close;
    int off_beat, drop_at;
    addr_bad = (b.flip[4:0] != 0) || b.flip[8] || b.flip[9];
    ctl_bad = b.flip[5] || b.flip[6] || b.flip[7] || (b.pin_len_xor != 0);
    shape_bad = (b.burst == 3) || (b.size > BusLog2) ||
        (b.burst == 2 && !(b.len inside {1, 3, 7, 15})) ||
        (b.burst == 2 && (b.addr % (1 << b.size)) != 0);
    w = win_match(b.addr);
    x = translate(b.addr, w);
    e = '0;
    e.port = PortW'(PortIdx);
    e.id = AxiIdW'(b.id);
    if (ctl_bad) begin
      exp_fault[FC_AW_CTL_PAR]++;
      if (bad_beat >= 0) exp_fault[FC_W_PAR]++;
      return;
    end
    // A WLAST on another beat than the last, or none at all, drops the burst from there on
    off_beat = (wlast_at < 0 || wlast_at == b.len) ? -1 : (wlast_at < b.len ? wlast_at : b.len);
    drop_at = bad_beat;
    if (off_beat >= 0 && (drop_at < 0 || off_beat < drop_at)) drop_at = off_beat;
    if (w_broken) drop_at = 0;
    if (off_beat >= 0 && !w_broken) exp_fault[FC_WLAST]++;
    if (off_beat >= 0) w_broken = 1;
    if (addr_bad) exp_fault[FC_AW_ADDR_PAR]++;
    else if (w < 0) exp_fault[FC_WIN_MISS]++;
    if (addr_bad || w < 0 || shape_bad || safe) begin
      e.kind  = WL_DROP;
      e.first = 1;
      e.last  = 1;
      e.resp  = (w < 0 && !addr_bad && !safe) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      e.lpar  = '1;
      e.laddr = 34'(walk_last(x, b) >> 6);
      e.apar  = par_addr({e.laddr, 6'd0}) ^ b.flip[4:0];
      exp_wl.push_back(e);
      if (bad_beat >= 0) exp_fault[FC_W_PAR]++;
      return;
    end
    emitted = 0;
    mask = '0;
    data = '0;
    lpar = '1;
    for (int n = 0; n <= b.len; n++) begin
      a = beat_addr(b.addr, b.len, b.size, b.burst, n);
      if (n == drop_at) begin
        if (bad_beat >= 0) exp_fault[FC_W_PAR]++;
        e.kind  = WL_DROP;
        e.first = (emitted == 0);
        e.last  = 1;
        e.resp  = AXI_RESP_SLVERR;
        e.mask  = '0;
        e.data  = '0;
        e.lpar  = '1;
        e.laddr = 34'(translate(walk_last(b.addr, b), w) >> 6);
        e.apar  = par_addr({e.laddr, 6'd0});
        exp_wl.push_back(e);
        return;
      end
      for (int j = 0; j < StrbW; j++) begin
        if (beats[n].strb[j]) begin
          int lane;
          lane = (a % 64) / StrbW * StrbW + j;
          mask[lane] = 1;
          data[8*lane+:8] = beats[n].data[8*j+:8];
          lpar[lane] = ^beats[n].data[8*j+:8];
        end
      end
      if (n == b.len) begin
        close = 1;
      end else begin
        na = beat_addr(b.addr, b.len, b.size, b.burst, n + 1);
        close = (b.burst != 0) && (((na >> 6) != (a >> 6)) || (na < a));
      end
      if (close) begin
        e.kind  = (mask != 0) ? WL_WRITE : WL_NULL;
        e.first = (emitted == 0);
        e.last  = (n == b.len);
        e.resp  = AXI_RESP_OKAY;
        e.mask  = mask;
        e.data  = data;
        e.lpar  = lpar;
        e.laddr = 34'(translate(a, w) >> 6);
        e.apar  = par_addr({e.laddr, 6'd0});
        exp_wl.push_back(e);
        emitted++;
        mask = '0;
        data = '0;
        lpar = '1;
      end
    end
  endtask

  // Strobe patterns: 0 full lanes, 1 random subset, 2 zero from beat zero_from on
  task automatic write_burst(input ax_t b, input int strb_mode, input int zero_from,
                             input int bad_beat);
    wbeat_t beats[$];
    for (int n = 0; n <= b.len; n++) begin
      wbeat_t beat;
      bit [StrbW-1:0] lanes;
      lanes = beat_lanes(b, n);
      for (int k = 0; k < DataW / 32; k++) beat.data[32*k+:32] = $urandom;
      case (strb_mode)
        0: beat.strb = lanes;
        1: beat.strb = lanes & StrbW'({$urandom, $urandom});
        2: beat.strb = (n >= zero_from) ? '0 : lanes;
        default: beat.strb = (n < zero_from) ? '0 : lanes;
      endcase
      beat.inj  = 0;
      beat.last = (wlast_at >= 0) ? (n == wlast_at) : (n == b.len);
      beat.flip = (n == bad_beat);
      beats.push_back(beat);
    end
    expect_write(b, beats, bad_beat);
    aw_q.push_back(b);
    foreach (beats[i]) w_q.push_back(beats[i]);
  endtask

  // Expected pieces of a read burst
  task automatic read_burst(input ax_t b);
    bit addr_bad, ctl_bad, shape_bad;
    int w;
    ckb_rline_t e;
    bit [39:0] a, na, x;
    int count;
    bit [39:0] first_addr;
    addr_bad = (b.flip[4:0] != 0) || b.flip[8] || b.flip[9];
    ctl_bad = b.flip[5] || b.flip[6] || b.flip[7] || (b.pin_len_xor != 0);
    shape_bad = (b.burst == 3) || (b.size > BusLog2) ||
        (b.burst == 2 && !(b.len inside {1, 3, 7, 15})) ||
        (b.burst == 2 && (b.addr % (1 << b.size)) != 0);
    w = win_match(b.addr);
    x = translate(b.addr, w);
    ar_q.push_back(b);
    if (ctl_bad) begin
      exp_fault[FC_AR_CTL_PAR]++;
      return;
    end
    if (addr_bad) exp_fault[FC_AR_ADDR_PAR]++;
    else if (w < 0) exp_fault[FC_WIN_MISS]++;
    e = '0;
    e.port = PortW'(PortIdx);
    e.id = AxiIdW'(b.id);
    e.size = b.size > BusLog2 ? 3'(BusLog2) : b.size;
    e.fixed = (b.burst == 0);
    if (addr_bad || w < 0 || shape_bad || safe) begin
      e.err = 1;
      e.resp = (w < 0 && !addr_bad && !safe) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      e.laddr = 34'(x >> 6);
      e.apar = par_addr({e.laddr, 6'd0}) ^ b.flip[4:0];
      e.offset = x[5:0];
      for (int left = b.len + 1; left > 0; left -= 64) begin
        e.first  = (left == b.len + 1);
        e.last   = (left <= 64);
        e.nbeats = 7'(left > 64 ? 64 : left);
        exp_rl.push_back(e);
      end
      return;
    end
    count = 0;
    for (int n = 0; n <= b.len; n++) begin
      bit close;
      a = beat_addr(b.addr, b.len, b.size, b.burst, n);
      if (count == 0) first_addr = a;
      count++;
      if (n == b.len) begin
        close = 1;
      end else begin
        na = beat_addr(b.addr, b.len, b.size, b.burst, n + 1);
        close = (b.burst == 0) ? (count == 64) : (((na >> 6) != (a >> 6)) || (na < a));
      end
      if (close) begin
        e.first  = (n + 1 == count);
        e.last   = (n == b.len);
        e.laddr  = 34'(translate(first_addr, w) >> 6);
        e.apar   = par_addr({e.laddr, 6'd0});
        e.offset = first_addr[5:0];
        e.nbeats = 7'(count);
        exp_rl.push_back(e);
        count = 0;
      end
    end
  endtask

  // DRIVERS
  task automatic drive_aw();
    ax_t b;
    forever begin
      @(negedge clk);
      if ((awvalid && awready_q) || !rst_n) awvalid = 0;
      if (rst_n && !awvalid && aw_q.size() > 0 && (full_rate || ($urandom % 100) < 80)) begin
        b = aw_q.pop_front();
        awvalid = 1;
        aw_cur_answered = !(b.flip[5] || b.flip[6] || b.flip[7] || b.pin_len_xor != 0);
        aw_cur_bad = (b.flip != 0) || (b.pin_len_xor != 0) || (win_match(b.addr) < 0);
        awid = b.id;
        awaddr = b.addr ^ b.pin_xor;
        awlen = b.len ^ b.pin_len_xor;
        awsize = b.size;
        awburst = b.burst;
        awlock = 0;
        awcache = 4'h3;
        awqos = 0;
        awprot = 3'h2;
        awaddr_par = (b.pin_xor != 0) ? par_addr(b.addr ^ b.pin_xor) :
            par_addr(b.addr) ^ b.flip[4:0];
        awctl_par = {par8({5'd0, 3'h2}), par8({4'h3, 4'h0}), par8({2'd0, 1'b0, b.size, b.burst}),
                     par8(b.len), par8(8'(b.id))} ^ b.flip[9:5];
      end
    end
  endtask

  always @(posedge clk) begin
    awready_q <= awvalid && awready;
    wready_q  <= wvalid && wready;
    arready_q <= arvalid && arready;
  end

  task automatic drive_w();
    wbeat_t beat;
    forever begin
      @(negedge clk);
      if ((wvalid && wready_q) || !rst_n) wvalid = 0;
      if (rst_n && !wvalid && w_q.size() > 0 && !hold_w && (full_rate || ($urandom % 100) < 85)) begin
        beat = w_q.pop_front();
        if (w_inj_next) begin
          beat.inj   = 1;
          beat.flip  = 0;
          w_inj_next = 0;
        end
        wvalid = 1;
        w_cur_bad = beat.flip || beat.inj;
        wdata = beat.data;
        wstrb = beat.strb;
        wlast = beat.last;
        for (int i = 0; i < StrbW; i++) wdata_par[i] = par8(beat.data[8*i+:8]);
        for (int j = 0; j < StrbW / 8; j++) wstrb_par[j] = par8(beat.strb[8*j+:8]);
        wlast_par = par8({7'd0, beat.last});
        if (beat.flip) wdata_par[3] = !wdata_par[3];
        if (beat.inj) begin
          wdata[5] = !wdata[5];
          wdata_par[0] = par8(wdata[7:0]);
        end
      end
    end
  endtask

  task automatic drive_ar();
    ax_t b;
    forever begin
      @(negedge clk);
      if ((arvalid && arready_q) || !rst_n) arvalid = 0;
      if (rst_n && !arvalid && ar_q.size() > 0 && (full_rate || ($urandom % 100) < 80)) begin
        b = ar_q.pop_front();
        arvalid = 1;
        ar_cur_answered = !(b.flip[5] || b.flip[6] || b.flip[7] || b.pin_len_xor != 0);
        ar_cur_bad = (b.flip != 0) || (b.pin_len_xor != 0) || (win_match(b.addr) < 0);
        arid = b.id;
        araddr = b.addr ^ b.pin_xor;
        arlen = b.len ^ b.pin_len_xor;
        arsize = b.size;
        arburst = b.burst;
        arlock = 0;
        arcache = 4'h3;
        arqos = 0;
        arprot = 3'h2;
        araddr_par = (b.pin_xor != 0) ? par_addr(b.addr ^ b.pin_xor) :
            par_addr(b.addr) ^ b.flip[4:0];
        arctl_par = {par8({5'd0, 3'h2}), par8({4'h3, 4'h0}), par8({2'd0, 1'b0, b.size, b.burst}),
                     par8(b.len), par8(8'(b.id))} ^ b.flip[9:5];
      end
    end
  endtask

  // Engine side of B: one response per burst whose last entry was taken
  task automatic drive_b();
    logic shown;
    shown = 0;
    forever begin
      @(negedge clk);
      if ((b_valid && b_ready_q) || !rst_n) b_valid = 0;
      if (rst_n && !b_valid && !hold_engine && b_drive_q.size() > 0 &&
          (full_rate || ($urandom % 100) < 70)) begin
        b_t b;
        b = b_drive_q.pop_front();
        b_valid = 1;
        b_id = 6'(b.id);
        b_resp = ckb_resp_e'(b.resp);
      end
    end
  endtask

  task automatic drive_r();
    forever begin
      @(negedge clk);
      if ((r_valid && r_ready_q) || !rst_n) r_valid = 0;
      if (rst_n && !r_valid && !hold_engine && r_drive_q.size() > 0 &&
          (full_rate || ($urandom % 100) < 80)) begin
        r_t r;
        r = r_drive_q.pop_front();
        r_valid = 1;
        r_id = 6'(r.id);
        r_data = r.row;
        r_par = r.row_par;
        r_resp = ckb_resp_e'(r.resp);
        r_last = r.last;
        r_upper = r.upper;
      end
    end
  endtask

  always @(posedge clk) begin
    b_ready_q <= b_valid && b_ready;
    r_ready_q <= r_valid && r_ready;
  end

  // MONITORS
  always @(negedge clk) begin
    wline_ready <= ($urandom % 100) < ready_pct;
    rline_ready <= ($urandom % 100) < ready_pct;
    bready <= ($urandom % 100) < ready_pct;
    rready <= !hold_r && (($urandom % 100) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && wline_valid && wline_ready) begin
      wl_seen++;
      if (exp_wl.size() == 0) begin
        $error("unexpected write entry %p", wline);
        errors++;
      end else begin
        ckb_wline_t e;
        e = exp_wl.pop_front();
        if (wline !== e) begin
          $error("write entry mismatch\n  seen %p\n  want %p", wline, e);
          errors++;
        end
      end
      if (wline.last) begin
        b_drive_q.push_back('{id: IdW'(wline.id), resp: wline.resp});
        b_exp_q.push_back('{id: IdW'(wline.id), resp: wline.resp});
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rline_valid && rline_ready) begin
      rl_seen++;
      if (exp_rl.size() == 0) begin
        $error("unexpected read piece %p", rline);
        errors++;
      end else begin
        ckb_rline_t e;
        e = exp_rl.pop_front();
        if (rline !== e) begin
          $error("read piece mismatch\n  seen %p\n  want %p", rline, e);
          errors++;
        end
      end
      for (int k = 0; k < rline.nbeats; k++) begin
        r_t r;
        for (int i = 0; i < 8; i++) r.row[32*i+:32] = $urandom;
        for (int i = 0; i < 32; i++) r.row_par[i] = par8(r.row[8*i+:8]) ^ (($urandom % 16) == 0);
        if (r_all_bad) r.row_par = ~par_rows(r.row);
        r.id = IdW'(rline.id);
        r.upper = $urandom % 2;
        r.resp = rline.err ? rline.resp : 2'd0;
        r.last = rline.last && (k == rline.nbeats - 1);
        r_drive_q.push_back(r);
        r_exp_q.push_back(r);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      b_t e;
      bit bpar_fix;
      b_seen++;
      if (b_exp_q.size() == 0) begin
        $error("unexpected B");
        errors++;
      end else begin
        e = b_exp_q.pop_front();
        if (b_out_count == b_flip_at || b_flip_more.exists(b_out_count)) begin
          if (bid !== (e.id ^ 1) || bpar !== {par8({6'd0, e.resp}), par8(8'(e.id))}) begin
            $error("B with injected flip: seen id %0h par %b", bid, bpar);
            errors++;
          end
          e.id = bid;
          exp_fault[FC_B_EGR_PAR]++;
          bpar_fix = 1;
        end else begin
          bpar_fix = 0;
        end
        b_out_count++;
        if (bresp !== e.resp || (!bpar_fix && (bid !== e.id || bpar !== {par8(
                {6'd0, e.resp}
            ), par8(
                8'(e.id)
            )}))) begin
          $error("B mismatch: seen id %0h resp %0d par %b, want id %0h resp %0d", bid, bresp, bpar,
                 e.id, e.resp);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      r_t e;
      bit [DataW-1:0] want_data;
      bit [StrbW-1:0] want_par;
      bit rpar_fix;
      r_seen++;
      if (r_exp_q.size() == 0) begin
        $error("unexpected R");
        errors++;
      end else begin
        e = r_exp_q.pop_front();
        want_data = (DataW == 256) ? DataW'(e.row) : (e.upper ? e.row[255-:DataW] : DataW'(e.row));
        want_par = (DataW == 256) ? StrbW'(e.row_par) :
            (e.upper ? e.row_par[31-:StrbW] : StrbW'(e.row_par));
        rpar_fix = 0;
        if (r_out_count == r_flip_at && r_flip_bit < RHdrW) begin
          if (rid !== (e.id ^ 1) || rctl_par !== {par8(
                  {5'd0, e.last, e.resp}
              ), par8(
                  8'(e.id)
              )}) begin
            $error("R with injected flip: seen id %0h par %b", rid, rctl_par);
            errors++;
          end
          e.id = rid;
          exp_fault[FC_R_HDR_PAR]++;
          rpar_fix = 1;
        end else if (r_out_count == r_flip_at && r_flip_bit < RHdrW + DataW) begin
          want_data[r_flip_bit-RHdrW] = !want_data[r_flip_bit-RHdrW];
        end else if (r_out_count == r_flip_at) begin
          want_par[r_flip_bit-RHdrW-DataW] = !want_par[r_flip_bit-RHdrW-DataW];
        end
        r_out_count++;
        // An OKAY beat with a wrong lane parity is reported at egress; error beats are not
        if (!rpar_fix && e.resp == 2'd0 && want_par !== par_lanes(want_data)) begin
          exp_fault[FC_R_DATA_PAR]++;
        end
        if (rid !== e.id || rresp !== e.resp || rlast !== e.last || rdata !== want_data ||
            rdata_par !== want_par ||
            (!rpar_fix && rctl_par !== {par8(
                {5'd0, e.last, e.resp}
            ), par8(
                8'(e.id)
            )})) begin
          $error("R mismatch: seen id %0h resp %0d last %0d par %b", rid, rresp, rlast, rctl_par);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < $size(fault); k++) begin
        if (fault[k].valid) begin
          seen_fault[fault[k].code]++;
          if (fault[k].index != 8'(PortIdx)) begin
            $error("fault index %0d", fault[k].index);
            errors++;
          end
        end
      end
      if (inj_fire) inj_fires++;
    end
  end

  // TEST STEPS
  // Acceptance stops while traffic runs; idle must mean every accepted burst was answered
  task automatic pause_until_idle(input int after);
    int guard;
    repeat (after) @(posedge clk);
    @(negedge clk);
    accept_en = 0;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > 2 && (awvalid && awready || arvalid && arready)) begin
        $error("AW or AR taken while acceptance is stopped");
        errors++;
      end
    end while (!idle && guard < 50000);
    @(negedge clk);
    if (!idle || aw_answerable != b_total || ar_answerable != rlast_total) begin
      $error("idle %0d with %0d of %0d writes and %0d of %0d reads answered", idle, b_total,
             aw_answerable, rlast_total, ar_answerable);
      errors++;
    end
    pauses++;
    accept_en = 1;
  endtask
  always @(posedge clk) begin
    cycle++;
    if (rst_n && wvalid && wready) begin
      if (w_first < 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end
  end

  task automatic check_ready_low(input string step);
    if (awready !== 0 || wready !== 0 || arready !== 0 || b_ready !== 0 || r_ready !== 0 ||
        bvalid !== 0 || rvalid !== 0 || wline_valid !== 0 || rline_valid !== 0) begin
      $error("%s: ready or valid high in reset", step);
      errors++;
    end
  endtask

  task automatic reset_mid_traffic();
    ax_t b;
    for (int i = 0; i < 40; i++) begin
      write_burst(rand_burst(0), $urandom % 4, 0, -1);
      read_burst(rand_burst(0));
    end
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    exp_wl.delete();
    exp_rl.delete();
    b_drive_q.delete();
    b_exp_q.delete();
    r_drive_q.delete();
    r_exp_q.delete();
    for (int k = 0; k < 3; k++) par_due[k].delete();
    b_in_count  = 0;
    b_out_count = 0;
    r_in_count  = 0;
    r_out_count = 0;
    b_flip_more.delete();
    repeat (3) begin
      @(posedge clk);
      check_ready_low("reset in traffic");
    end
    @(negedge clk);
    for (int c = 0; c < 32; c++) begin
      exp_fault[c]  = 0;
      seen_fault[c] = 0;
    end
    rst_n = 1;
    both(mk(1, 40'h00_000C_0000, 2 * Parts - 1, BusLog2, 1), 0);
    wait_idle();
    check_faults("reset in traffic");
  endtask

  // Reset with nothing in flight
  task automatic reset_idle();
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    b_in_count = 0;
    b_out_count = 0;
    r_in_count = 0;
    r_out_count = 0;
    b_flip_more.delete();
    w_broken = 0;
    rst_n = 1;
    repeat (3) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) accepts++;
    if (rst_n && arvalid && arready) ar_accepts++;
  end

  task automatic inject(input ckb_inj_point_e point, input int bit_idx);
    @(negedge clk);
    inj = '{armed: 1'b1, point: point, bit_idx: 9'(bit_idx)};
    b_inj_pending = (point == INJ_B);
    r_inj_pending = (point == INJ_R);
    if (point == INJ_R) r_flip_bit = bit_idx;
    fork
      begin
        do @(posedge clk); while (!inj_fire);
        @(negedge clk);
        inj.armed = 1'b0;
      end
    join_none
  endtask

  // Legal random burst inside one page; mode 1 keeps it short
  function automatic ax_t rand_burst(input int mode);
    ax_t b;
    int size, burst, len, room;
    bit [39:0] page;
    size = $urandom % (BusLog2 + 1);
    burst = $urandom % 3;
    page = {8'($urandom), 32'($urandom)} & 40'hFF_FFFF_F000;
    b = mk($urandom % (1 << IdW), page, 0, size, burst);
    b.addr[11:0] = 12'($urandom);
    if (burst == 2) begin
      len = wrap_lens[$urandom%4];
      b.addr[11:0] = b.addr[11:0] & ~12'((1 << size) - 1);
    end else if (burst == 0) begin
      len = $urandom % 16;
    end else begin
      room = (4096 - ((b.addr[11:0] >> size) << size)) >> size;
      len  = $urandom % (mode == 1 ? 12 : 64);
      if (len >= room) len = room - 1;
    end
    b.len = 8'(len);
    return b;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while ((aw_q.size() || w_q.size() || ar_q.size() || exp_wl.size() || exp_rl.size() ||
                b_exp_q.size() || r_exp_q.size() || !idle || awvalid || wvalid || arvalid) &&
               guard < 200000);
    repeat (4) @(posedge clk);
    if (!idle || exp_wl.size() || exp_rl.size() || b_exp_q.size() || r_exp_q.size()) begin
      $error("not idle: idle %0d wl %0d rl %0d b %0d r %0d", idle, exp_wl.size(), exp_rl.size(),
             b_exp_q.size(), r_exp_q.size());
      errors++;
    end
  endtask

  task automatic check_faults(input string step);
    for (int c = 0; c < 32; c++) begin
      if (exp_fault[c] != seen_fault[c]) begin
        $error("%s: fault code %0d seen %0d times, want %0d", step, c, seen_fault[c], exp_fault[c]);
        errors++;
      end
      exp_fault[c]  = 0;
      seen_fault[c] = 0;
    end
  endtask

  function automatic ax_t mk(input int id, input bit [39:0] addr, input int len, input int size,
                             input int burst);
    ax_t b;
    b.id = IdW'(id);
    b.addr = addr;
    b.len = 8'(len);
    b.size = 3'(size);
    b.burst = 2'(burst);
    b.flip = '0;
    b.pin_xor = '0;
    b.pin_len_xor = '0;
    return b;
  endfunction

  task automatic both(input ax_t b, input int strb_mode);
    write_burst(b, strb_mode, 0, -1);
    read_burst(b);
  endtask

  initial begin
    ax_t b;
    int par_bits[7] = '{0, 1, 2, 3, 4, 8, 9};  // address bytes, cache, protection
    done_o = 0;
    for (int c = 0; c < 32; c++) begin
      exp_fault[c]  = 0;
      seen_fault[c] = 0;
    end
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    b_valid = 0;
    r_valid = 0;
    inj = '0;
    cfg = '0;
    accept_en = 1;
    safe = 0;
    win[0] = '{en: 1, size_log2: 40, base: 0, target: 0};
    for (int w = 1; w < 4; w++) win[w] = '{en: 0, size_log2: 12, base: 0, target: 0};
    apply_windows();
    repeat (3) begin
      @(posedge clk);
      check_ready_low("reset");
    end
    @(negedge clk);
    rst_n = 1;
    fork
      drive_aw();
      drive_w();
      drive_ar();
      drive_b();
      drive_r();
    join_none

    // Full-line INCR
    for (int i = 0; i < 8; i++) begin
      both(mk(i, 40'h12_3456_0000 + 40'(i * 64), Parts - 1, BusLog2, 1), 0);
    end
    both(mk(5, 40'h00_0000_1000, 4 * Parts - 1, BusLog2, 1), 0);
    wait_idle();
    check_faults("full lines");

    // Narrow and unaligned INCR
    for (int i = 0; i < 40; i++) begin
      b = rand_burst(1);
      both(b, i % 2);
    end
    wait_idle();
    check_faults("narrow and unaligned");

    // Zero strobes on one side of a line boundary
    b = mk(3, 40'h00_0001_0020, 2 * Parts - 1, BusLog2, 1);
    write_burst(b, 2, Parts, -1);
    write_burst(b, 3, Parts, -1);
    b = mk(4, 40'h00_0001_0030, 3, 2, 1);
    write_burst(b, 3, 2, -1);
    write_burst(b, 2, 2, -1);
    b = mk(5, 40'h00_0001_0080, Parts - 1, BusLog2, 1);
    write_burst(b, 2, 0, -1);
    wait_idle();
    check_faults("zero strobes");

    // WRAP, each length and several start points
    foreach (wrap_lens[k]) begin
      for (int size = 0; size <= BusLog2; size++) begin
        for (int start = 0; start < 4; start++) begin
          bit [39:0] addr;
          addr = 40'h00_0002_0000 + 40'(((start * 5 + k) << size) & 12'hFFF);
          both(mk(k, addr, wrap_lens[k], size, 2), start % 2);
        end
      end
    end
    wait_idle();
    check_faults("wrap");

    // FIXED, narrow with random strobes, later strobes win
    for (int i = 0; i < 16; i++) begin
      b = mk(i, 40'h00_0003_0000 + 40'($urandom % 4096), $urandom % 16, $urandom % (BusLog2 + 1),
             0);
      b.addr = (b.addr & ~40'((1 << b.size) - 1)) | 40'($urandom % (1 << b.size));
      both(b, 1);
    end
    b = mk(9, 40'h00_0003_0100, 255, 0, 0);
    read_burst(b);
    wait_idle();
    check_faults("fixed");

    // Unsupported shapes are answered SLVERR
    both(mk(1, 40'h00_0004_0000, 3, 1, 3), 0);
    both(mk(2, 40'h00_0004_0100, 2, 1, 2), 0);
    both(mk(3, 40'h00_0004_0202, 3, 2, 2), 0);
    if (BusLog2 < 5) both(mk(4, 40'h00_0004_0300, 1, 5, 1), 0);
    wait_idle();
    check_faults("shapes");

    // W parity on a later beat after earlier lines were handed on
    b = mk(7, 40'h00_0005_0000, 4 * Parts - 1, BusLog2, 1);
    write_burst(b, 0, 0, 2 * Parts + 1);
    b = mk(7, 40'h00_0005_1000, 4 * Parts - 1, BusLog2, 1);
    write_burst(b, 0, 0, 0);
    b = mk(8, 40'h00_0005_2010, 5, 2, 1);
    write_burst(b, 1, 0, 5);
    write_burst(mk(7, 40'h00_0005_3000, Parts - 1, BusLog2, 1), 0, 0, -1);
    wait_idle();
    check_faults("w parity");

    // AW and AR parity, each byte
    for (int bit_idx = 0; bit_idx < 10; bit_idx++) begin
      b = mk(bit_idx, 40'h00_0006_0000 + 40'(bit_idx * 256), 2 * Parts - 1, BusLog2, 1);
      b.flip[bit_idx] = 1;
      write_burst(b, 0, 0, -1);
      read_burst(b);
      write_burst(mk(bit_idx, 40'h00_0006_8000, Parts - 1, BusLog2, 1), 0, 0, -1);
    end
    wait_idle();
    check_faults("address and control parity");

    // Corrupted LEN: W beats are taken up to WLAST and the next burst is unharmed
    b = mk(2, 40'h00_000F_0000, 2 * Parts - 1, BusLog2, 1);
    b.pin_len_xor = 8'h04;
    both(b, 0);
    both(mk(3, 40'h00_000F_1000, 2 * Parts - 1, BusLog2, 1), 0);
    b = mk(4, 40'h00_000F_2000, 9, BusLog2, 1);
    b.pin_len_xor = 8'h01;
    both(b, 0);
    both(mk(5, 40'h00_000F_3000, Parts - 1, BusLog2, 1), 0);
    wait_idle();
    check_faults("corrupted length");

    // Translation, window priority and misses
    win[0] = '{en: 1, size_log2: 20, base: 40'h00_0010_0000, target: 40'h51_2340_0000};
    win[1] = '{en: 1, size_log2: 16, base: 40'h00_0010_0000, target: 40'hAA_0000_0000};
    win[2] = '{en: 1, size_log2: 12, base: 40'h00_0020_3000, target: 40'h7F_FFFF_F000};
    win[3] = '{en: 1, size_log2: 30, base: 40'h80_4000_0000, target: 40'h00_0000_0000};
    @(negedge clk);
    apply_windows();
    repeat (2) @(posedge clk);
    both(mk(1, 40'h00_0010_0040, Parts - 1, BusLog2, 1), 0);
    both(mk(2, 40'h00_001F_FFC0, Parts - 1, BusLog2, 1), 0);
    both(mk(3, 40'h00_0020_3FC0, Parts - 1, BusLog2, 1), 0);
    both(mk(4, 40'h80_7FFF_F010, 3, 2, 1), 1);
    both(mk(5, 40'h00_0030_0000, Parts - 1, BusLog2, 1), 0);
    b = mk(6, 40'h00_0040_0000, Parts - 1, BusLog2, 1);
    b.flip[2] = 1;
    both(b, 0);
    wait_idle();
    check_faults("windows");

    // Address or attribute parity on a miss is answered SLVERR
    win[0] = '{en: 1, size_log2: 32, base: 0, target: 0};
    for (int w = 1; w < 4; w++) win[w].en = 0;
    @(negedge clk);
    apply_windows();
    repeat (2) @(posedge clk);
    foreach (par_bits[i]) begin
      b = mk(i, 40'h05_0000_0000 + 40'(i * 4096), Parts - 1, BusLog2, 1);
      b.flip[par_bits[i]] = 1;
      both(b, 0);
    end
    both(mk(7, 40'h05_0001_0000, Parts - 1, BusLog2, 1), 0);
    wait_idle();
    check_faults("parity on a miss");
    win[0] = '{en: 1, size_log2: 20, base: 40'h00_0010_0000, target: 40'h51_2340_0000};
    for (int w = 1; w < 4; w++) win[w].en = 1;
    @(negedge clk);
    apply_windows();
    repeat (2) @(posedge clk);

    // In the safe state a miss is still logged, and answered SLVERR
    @(negedge clk);
    safe = 1;
    both(mk(4, 40'h00_0032_0000, Parts - 1, BusLog2, 1), 0);
    both(mk(5, 40'h00_0010_0080, Parts - 1, BusLog2, 1), 0);
    wait_idle();
    @(negedge clk);
    safe = 0;
    check_faults("windows in the safe state");

    // A miss behind bursts that wait for W data is still reported at once
    hold_w = 1;
    for (int i = 0; i < 3; i++) begin
      write_burst(mk(i, 40'h00_0010_1000 + 40'(i * 4096), 8 * Parts - 1, BusLog2, 1), 0, 0, -1);
    end
    write_burst(mk(3, 40'h00_0031_0000, Parts - 1, BusLog2, 1), 0, 0, -1);
    repeat (60) @(posedge clk);
    if (par_due[0].size() != 0) begin
      $error("window miss not reported while bursts ahead wait for W data");
      errors++;
    end
    hold_w = 0;
    wait_idle();
    check_faults("windows behind waiting bursts");
    win[0] = '{en: 1, size_log2: 40, base: 0, target: 0};
    for (int w = 1; w < 4; w++) win[w] = '{en: 0, size_log2: 12, base: 0, target: 0};
    @(negedge clk);
    apply_windows();
    repeat (2) @(posedge clk);

    // Safe state
    @(negedge clk);
    safe = 1;
    both(mk(1, 40'h00_0007_0000, 2 * Parts - 1, BusLog2, 1), 0);
    both(mk(2, 40'h00_0007_0040, 99, 0, 0), 0);
    b = mk(3, 40'h00_0007_0080, Parts - 1, BusLog2, 1);
    b.flip[5] = 1;
    both(b, 0);
    wait_idle();
    @(negedge clk);
    safe = 0;
    check_faults("safe state");

    // Injection at every front-end point
    inject(INJ_W, 5);
    b = mk(1, 40'h00_0008_0000, 2 * Parts - 1, BusLog2, 1);
    w_inj_next = 1;
    write_burst(b, 0, 0, 0);
    wait_idle();
    inject(INJ_AW, 3);
    b = mk(2, 40'h00_0008_1000, Parts - 1, BusLog2, 1);
    b.flip[0] = 1;
    b.pin_xor = 40'h8;
    write_burst(b, 0, 0, -1);
    wait_idle();
    inject(INJ_AR, 9);
    b = mk(3, 40'h00_0008_2000, Parts - 1, BusLog2, 1);
    b.flip[1] = 1;
    b.pin_xor = 40'h200;
    read_burst(b);
    wait_idle();
    inject(INJ_B, 0);
    write_burst(mk(4, 40'h00_0008_3000, Parts - 1, BusLog2, 1), 0, 0, -1);
    wait_idle();
    inject(INJ_R, 0);
    read_burst(mk(5, 40'h00_0008_4000, Parts - 1, BusLog2, 1));
    wait_idle();
    inject(INJ_R, RHdrW + 9);
    read_burst(mk(5, 40'h00_0008_4040, Parts - 1, BusLog2, 1));
    wait_idle();
    inject(INJ_R, RHdrW + DataW + StrbW - 1);
    read_burst(mk(5, 40'h00_0008_4080, Parts - 1, BusLog2, 1));
    wait_idle();
    // Armed in the cycle after the handshake, while the transfer sits in the pin register
    full_rate = 1;
    b = mk(6, 40'h00_0008_5000, Parts - 1, BusLog2, 1);
    b.flip[0] = 1;
    b.pin_xor = 40'h8;
    write_burst(b, 0, 0, -1);
    do @(posedge clk); while (!(awvalid && awready));
    inject(INJ_AW, 3);
    wait_idle();
    b = mk(7, 40'h00_0008_6000, Parts - 1, BusLog2, 1);
    b.flip[1] = 1;
    b.pin_xor = 40'h200;
    read_burst(b);
    do @(posedge clk); while (!(arvalid && arready));
    inject(INJ_AR, 9);
    wait_idle();
    full_rate = 0;
    if (inj_fires != 9) begin
      $error("injection fired %0d times, want 9", inj_fires);
      errors++;
    end
    check_faults("injection");

    // Acceptance stopped: the pins refuse AW and AR, and W still flows
    @(negedge clk);
    accept_en = 0;
    repeat (2) @(posedge clk);
    both(mk(6, 40'h00_0009_0000, Parts - 1, BusLog2, 1), 0);
    repeat (50) begin
      @(posedge clk);
      if (awready || arready) begin
        $error("ready while acceptance is stopped");
        errors++;
      end
    end
    if (!idle) begin
      $error("not idle with acceptance stopped and nothing accepted");
      errors++;
    end
    @(negedge clk);
    accept_en = 1;
    wait_idle();
    check_faults("acceptance stopped");

    // Flow limits: W beats owed and lines waiting for W data
    hold_w  = 1;
    accepts = 0;
    for (int i = 0; i < 3; i++) begin
      write_burst(mk(i, 40'h00_000A_0000 + 40'(i * 4096), 255, 3, 1), 0, 0, -1);
    end
    repeat (100) @(posedge clk);
    if (accepts != 2) begin
      $error("%0d bursts of 256 beats accepted with no W data, want 2", accepts);
      errors++;
    end
    hold_w = 0;
    wait_idle();
    hold_w  = 1;
    accepts = 0;
    for (int i = 0; i < 2; i++) begin
      write_burst(mk(i, 40'h00_000B_0000 + 40'(i * 4096), 4096 / StrbW - 1, BusLog2, 1), 0, 0, -1);
    end
    repeat (100) @(posedge clk);
    if (accepts != 1) begin
      $error("%0d page bursts accepted with no W data, want 1", accepts);
      errors++;
    end
    hold_w = 0;
    wait_idle();

    hold_w  = 1;
    accepts = 0;
    write_burst(mk(1, 40'h00_000A_0000, 255, 0, 1), 0, 0, -1);
    write_burst(mk(2, 40'h00_000A_1000, 254, 0, 1), 0, 0, -1);
    write_burst(mk(3, 40'h00_000A_2000, 0, 0, 1), 0, 0, -1);
    write_burst(mk(4, 40'h00_000A_3000, 0, 0, 1), 0, 0, -1);
    repeat (100) @(posedge clk);
    if (accepts != 3) begin
      $error("%0d bursts accepted up to 512 owed W beats, want 3", accepts);
      errors++;
    end
    hold_w = 0;
    wait_idle();

    hold_r = 1;
    ar_accepts = 0;
    for (int i = 0; i < 3; i++) begin
      read_burst(mk(i, 40'h00_000A_8000 + 40'(i * 4096), 255, 0, 1));
    end
    repeat (600) @(posedge clk);
    if (ar_accepts != 2) begin
      $error("%0d read bursts of 256 beats accepted with R held, want 2", ar_accepts);
      errors++;
    end
    hold_r = 0;
    wait_idle();
    check_faults("flow limits");

    // Random mix with parity faults
    for (int i = 0; i < 300; i++) begin
      int bad;
      b = rand_burst(0);
      if ($urandom % 20 == 0) b.flip[$urandom%10] = 1;
      bad = ($urandom % 25 == 0) ? $urandom % (b.len + 1) : -1;
      write_burst(b, $urandom % 4, $urandom % (b.len + 1), bad);
      b = rand_burst(0);
      if ($urandom % 20 == 0) b.flip[$urandom%10] = 1;
      read_burst(b);
      if (i % 50 == 0) ready_pct = 20 + $urandom % 80;
    end
    fork
      begin
        pause_until_idle(400);
        pause_until_idle(700);
        pause_until_idle(900);
      end
    join_none
    wait_idle();
    while (pauses < 3) @(posedge clk);
    wait_idle();
    check_faults("random");

    // Full rate: one W beat per cycle, a line every 64 / bus-bytes cycles
    full_rate = 1;
    ready_pct = 100;
    repeat (5) @(posedge clk);
    w_first = -1;
    w_beats = 0;
    for (int i = 0; i < 64; i++) begin
      write_burst(mk(0, 40'h00_000D_0000 + 40'(i * 64), Parts - 1, BusLog2, 1), 0, 0, -1);
    end
    for (int i = 0; i < 16; i++) begin
      write_burst(mk(0, 40'h00_000E_0000 + 40'(i * 256), 4 * Parts - 1, BusLog2, 1), 0, 0, -1);
    end
    wait_idle();
    if (w_last - w_first + 1 > w_beats + 4) begin
      $error("W took %0d cycles for %0d beats", w_last - w_first + 1, w_beats);
      errors++;
    end
    $display("%m: %0d W beats in %0d cycles at full rate", w_beats, w_last - w_first + 1);
    full_rate = 0;
    ready_pct = 70;
    check_faults("full rate");

    // B and R egress faults in the same cycles, with a B fault every second cycle, are each
    // reported
    full_rate = 1;
    ready_pct = 100;
    r_all_bad = 1;
    hold_engine = 1;
    for (int i = 0; i < 24; i++) begin
      both(mk(i, 40'h00_0012_0000 + 40'(i * 64), Parts - 1, BusLog2, 1), 0);
    end
    while (b_drive_q.size() < 24 || r_drive_q.size() < 24 * Parts) @(posedge clk);
    @(negedge clk);
    inj = '{armed: 1'b1, point: INJ_B, bit_idx: 9'd0};
    b_train = 1;
    hold_engine = 0;
    while (b_drive_q.size() > 0) begin
      @(negedge clk);
      inj.armed = !b_train_fired;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    inj = '0;
    b_train = 0;
    wait_idle();
    if (b_flip_more.size() < 8) begin
      $error("%0d B flips in the train, want 8 or more", b_flip_more.size());
      errors++;
    end
    r_all_bad = 0;
    full_rate = 0;
    ready_pct = 70;
    check_faults("B and R egress faults together");

    // WLAST early, then missing: the rest of the burst and every later line of the port are
    // dropped until reset, and only the first disagreement is reported
    write_burst(mk(1, 40'h00_0011_0000, 4 * Parts - 1, BusLog2, 1), 0, 0, -1);
    wlast_at = Parts + 1;
    write_burst(mk(2, 40'h00_0011_1000, 4 * Parts - 1, BusLog2, 1), 0, 0, -1);
    wlast_at = 0;
    write_burst(mk(3, 40'h00_0011_2000, 2 * Parts - 1, BusLog2, 1), 0, 0, -1);
    wlast_at = -1;
    both(mk(4, 40'h00_0011_3000, 2 * Parts - 1, BusLog2, 1), 0);
    b = mk(5, 40'h00_0011_4000, Parts - 1, BusLog2, 1);
    b.flip[2] = 1;
    write_burst(b, 0, 0, -1);
    wait_idle();
    check_faults("early WLAST");
    reset_idle();
    write_burst(mk(6, 40'h00_0011_5000, 2 * Parts - 1, BusLog2, 1), 0, 0, -1);
    wlast_at = 2 * Parts;
    write_burst(mk(7, 40'h00_0011_6000, 2 * Parts - 1, BusLog2, 1), 0, 0, -1);
    wlast_at = -1;
    write_burst(mk(8, 40'h00_0011_7000, Parts - 1, BusLog2, 1), 0, 0, -1);
    wait_idle();
    check_faults("missing WLAST");
    reset_idle();
    // A burst not performed is checked too, and keeps its response
    b = mk(9, 40'h00_0011_8000, 2 * Parts - 1, BusLog2, 1);
    b.flip[1] = 1;
    wlast_at = 0;
    write_burst(b, 0, 0, -1);
    wlast_at = -1;
    wait_idle();
    check_faults("WLAST of a burst not performed");
    reset_idle();
    both(mk(10, 40'h00_0011_9000, 2 * Parts - 1, BusLog2, 1), 0);
    wait_idle();
    check_faults("after WLAST resets");

    reset_mid_traffic();

    $display("%m: %0d write entries, %0d read pieces, %0d B, %0d R, %0d errors", wl_seen, rl_seen,
             b_seen, r_seen, errors);
    done_o = 1;
  end

endmodule
