// Unit testbench of the write engine with a small home node, snooping cache and credit model.
`timescale 1ns / 1ps

module tb_wr #(
    parameter int unsigned NumPorts = 1,
    parameter logic [15:0] Weights  = 16'h1111  // commit picks per turn, four bits a port
);
  import ckb_pkg::*;

`ifdef TB_SMALL
  localparam int unsigned NumTrk = 4;
`else
  localparam int unsigned NumTrk = NumWrTrk;
`endif
  localparam int unsigned KeyIds = (NumPorts > 1) ? 16 : 64;  // IDs per port
  localparam int unsigned NumLines = 1024;

  // TEST SETTINGS
  string test_name;
  int num_bursts;
  int snoop_pct;  // chance per cycle of a cache request
  int null_pct;
  int drop_pct;
  int partial_pct;
  int half_pct;  // a partial mask stays inside one half of the line
  int merge_pct;  // next burst starts on the last line of the previous one of its ID
  int num_ids;
  int line_pool;  // lines in use, few so that they collide
  int lines_max;
  int valid_pct;
  int grant_lat_min;
  int perf_first;
  int perf_last;
  int grant_lat_max;
  int grant_extra;  // added to every grant, so that merges pile up behind one get-ownership
  int slow_line_grant;  // added to grants of line 0, the only line that ID 0 writes
  int slow_line_writes;
  int last_id0_entry;
  int wack_lat_max;
  int bready_pct;
  int acq_ready_pct;
  int rel_ready_pct;
  int dat_ready_pct;
  int srsp_ready_pct;
  int rel_pool;
  int dat_pool;
  int crd_loop;
  ckb_dmode_e dmode;
  int grant_err_pct;
  int wack_err_pct;
  int inject_count;
  int flush_at;  // cycle of the flush request, or 0
  int force_after;  // cycles from the flush request to the forced end, or 0
  int stall_grants;  // the home sends no grant from the flush on for this long
  int linkdown_at;  // cycle the link drops, or 0
  int linkdown_len;
  int linkdown_more;  // further drops after the first
  int slow_grant_at;  // get-ownership number whose grant is held back, or -1
  int slow_wack_at;
  int tick_period;
  int proto_test;
  int tail_drop_pct;
  int retry_value;
  int wrap_pct;  // a burst of two pieces of one line, as a WRAP burst gives
  int reset_at;  // cycle of a reset in mid-traffic, or 0
  int flush_lag;  // cycles from a long loss of the link to its flush, or 0
  int flush_due;
  int link_up_at;
  int rel_hold_from;  // release-class credits are held back in this window, or 0
  int rel_hold_to;
  int dat_hold_from;  // DAT out credits are held back in this window, or 0
  int dat_hold_to;
  int flush_grant_err_pct;  // grant_err_pct from the flush on
  int retry_swap;  // RETRY_MAX drops to 0, 1 or 2 and back at this period, or 0
  bit reset_req;
  bit gen_parked;
  int bursts_lost;
  int allowed_faults;  // fault codes this test may raise
  int required_faults;  // fault codes this test must raise
  int fault_seen[32];
  int inj_fired;
  int inj_fire_at;
  bit flushing;
  bit link_down;
  int flush_started;
  int flush_done_at;
  int getown_count;
  int obs_count;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic wline_valid;
  logic wline_ready;
  ckb_wline_t wline;
  logic [NumPorts-1:0] b_valid;
  logic [NumPorts-1:0] b_ready;
  logic [AxiIdW-1:0] b_id[NumPorts];
  ckb_resp_e b_resp[NumPorts];
  logic acq_valid;
  logic acq_ready;
  ckb_flit_t acq_flit;
  logic [AddrBytes-1:0] acq_apar;
  logic rel_valid;
  logic rel_ready;
  ckb_flit_t rel_flit;
  logic [AddrBytes-1:0] rel_apar;
  logic dato_valid;
  logic dato_ready;
  ckb_dat_hdr_t dato_hdr;
  logic [HalfW-1:0] dato_data;
  logic [HalfBytes-1:0] dato_par;
  logic [CrdW-1:0] rel_crd;
  logic [CrdW-1:0] dat_crd;
  logic rsp_valid;
  ckb_flit_t rsp_flit;
  logic snp_valid;
  logic snp_ready;
  ckb_flit_t snp_flit;
  logic srsp_valid;
  logic srsp_ready;
  ckb_flit_t srsp_flit;
  ckb_dmode_e [NumPorts-1:0] dmode_vec;
  logic [3:0] weight_vec[NumPorts];
  logic [3:0] retry_max;
  logic link_up;
  logic flush;
  logic flush_force;
  logic flush_done;
  logic [NumPorts-1:0] port_idle;
  logic [NumDom-1:0] dom_failed;
  logic [NumDom-1:0] dom_fail_clr;
  logic tick;
  logic [7:0] timeout_limit;
  ckb_fault_t [3:0] fault;
  ckb_inj_t inj;
  logic inj_fire;
  ckb_obs_t obs_b;

  ckb_wr #(
      .NumPorts(NumPorts),
      .NumTrk  (NumTrk)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wline_valid_i  (wline_valid),
      .wline_ready_o  (wline_ready),
      .wline_i        (wline),
      .b_valid_o      (b_valid),
      .b_ready_i      (b_ready),
      .b_id_o         (b_id),
      .b_resp_o       (b_resp),
      .acq_valid_o    (acq_valid),
      .acq_ready_i    (acq_ready),
      .acq_flit_o     (acq_flit),
      .acq_apar_o     (acq_apar),
      .rel_valid_o    (rel_valid),
      .rel_ready_i    (rel_ready),
      .rel_flit_o     (rel_flit),
      .rel_apar_o     (rel_apar),
      .dato_valid_o   (dato_valid),
      .dato_ready_i   (dato_ready),
      .dato_hdr_o     (dato_hdr),
      .dato_data_o    (dato_data),
      .dato_par_o     (dato_par),
      .rel_crd_i      (rel_crd),
      .dat_crd_i      (dat_crd),
      .rsp_valid_i    (rsp_valid),
      .rsp_flit_i     (rsp_flit),
      .snp_valid_i    (snp_valid),
      .snp_ready_o    (snp_ready),
      .snp_flit_i     (snp_flit),
      .srsp_valid_o   (srsp_valid),
      .srsp_ready_i   (srsp_ready),
      .srsp_flit_o    (srsp_flit),
      .dmode_i        (dmode_vec),
      .weight_i       (weight_vec),
      .retry_max_i    (retry_max),
      .link_up_i      (link_up),
      .flush_i        (flush),
      .flush_force_i  (flush_force),
      .flush_done_o   (flush_done),
      .port_idle_o    (port_idle),
      .dom_failed_o   (dom_failed),
      .dom_fail_clr_i (dom_fail_clr),
      .tick_i         (tick),
      .timeout_limit_i(timeout_limit),
      .fault_o        (fault),
      .inj_i          (inj),
      .inj_fire_o     (inj_fire),
      .obs_b_o        (obs_b)
  );

  // CLOCK AND RESET
  initial clk = 1'b0;
  always #1 clk = !clk;

  int unsigned now;
  int errors;

  always @(posedge clk) now <= now + 1;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", now, msg);
  endtask

  // REFERENCE RECORDS
  typedef struct {
    int burst;
    int id;
    int dom;
    bit ordered;
    bit is_write;
    logic [LineAddrW-1:0] line;
    logic [LineBytes-1:0] mask;
    bit visible;
    bit acked;
  } entry_t;

  typedef struct {
    int id;
    int dom;
    ckb_resp_e resp;
    int entries[$];
    bit exposed;  // a failure or flush may end its writes unwritten
  } burst_t;

  entry_t ents[int];
  burst_t bursts[int];
  int dom_pend[NumDom][$];  // writes not yet visible, in AW order per domain
  int b_expect[64][$];  // bursts per ID in AW order
  int tag_owner[256];  // entry holding each data tag, or -1
  int num_entries;
  int bursts_made;
  int failed_bursts;
  bit dom_hold[NumDom];
  int dom_fail_from[NumDom];  // oldest burst a failure of the domain may reach
  int bursts_done;
  int writes_seen;
  int merged_seen;
  int snoops_sent;
  int returned_seen;

  function automatic logic [7:0] tag_byte(int entry, int lane);
    return 8'(entry) ^ 8'(lane * 37);
  endfunction

  // Bursts are keyed by port and ID, which is also the per-ID domain
  function automatic int dom_of(int key);
    if (dmode == DMODE_PER_PORT) return (key / KeyIds) * KeyIds;
    return key;
  endfunction

  function automatic int pick_key();
    return $urandom_range(NumPorts - 1) * KeyIds + $urandom_range(num_ids - 1);
  endfunction

  // ENTRY SOURCE
  ckb_wline_t entry_fifo[$];
  int last_line_of_id[64];
  int next_line;

  function automatic ckb_wline_t make_line(int entry, int burst, int id, logic [LineAddrW-1:0] line,
                                           ckb_wline_kind_e kind, bit first, bit last);
    ckb_wline_t w;
    logic [LineBytes-1:0] mask;
    w = '0;
    w.kind = kind;
    w.first = first;
    w.last = last;
    w.resp = AXI_RESP_OKAY;
    w.port = PortW'(id / KeyIds);
    w.id = AxiIdW'(id % KeyIds);
    w.laddr = line;
    w.apar = odd_par_addr({line, 6'd0});
    mask = '0;
    if (kind == WL_WRITE) begin
      if (chance(partial_pct)) begin
        while (mask == '0) begin
          mask = {$urandom, $urandom};
          if (chance(50)) mask = mask & {$urandom, $urandom};
          if (chance(half_pct)) mask = chance(50) ? {32'd0, mask[31:0]} : {mask[63:32], 32'd0};
        end
      end else begin
        mask = '1;
      end
    end
    w.mask = mask;
    for (int b = 0; b < LineBytes; b++) begin
      w.data[8*b+:8] = mask[b] ? tag_byte(entry, b) : 8'd0;
      w.lpar[b] = odd_par8(w.data[8*b+:8]) ^ mask[b];
    end
    return w;
  endfunction

  task automatic gen_bursts();
    int entry;
    for (int burst = 0; burst < num_bursts; burst++) begin
      int id;
      int lines;
      bit tail_drop;
      bit wrap;
      logic [LineAddrW-1:0] line;
      burst_t binfo;
      if (flushing) break;
      while (link_down && (linkdown_len > 1000)) @(posedge clk);
      if (reset_req) begin
        gen_parked = 1'b1;
        wait (!reset_req);
        gen_parked = 1'b0;
      end
      // software keeps a failed domain quiet until it has cleared it
      id = pick_key();
      while ((dmode != DMODE_RELAXED) && (dom_failed[dom_of(
          id
      )] || dom_hold[dom_of(
          id
      )])) begin
        @(posedge clk);
        id = pick_key();
      end
      bursts_made++;
      binfo.id = id;
      binfo.dom = dom_of(id);
      binfo.resp = AXI_RESP_OKAY;
      // a line that reaches the engine in a flush or while the link is down ends without writing
      binfo.exposed = flushing || link_down || (int'(now) < link_up_at + 8);
      b_expect[id].push_back(burst);
      if (chance(drop_pct)) begin
        ckb_wline_t w;
        entry = num_entries++;
        w = make_line(entry, burst, id, '0, WL_DROP, 1'b1, 1'b1);
        w.resp = chance(50) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
        binfo.resp = w.resp;
        if (dmode != DMODE_RELAXED) begin
          dom_hold[dom_of(id)] = 1'b1;
          if (burst < dom_fail_from[dom_of(id)]) dom_fail_from[dom_of(id)] = burst;
        end
        ents[entry] = '{burst, id, dom_of(id), (dmode != DMODE_RELAXED), 1'b0, '0, '0, 1'b0, 1'b0};
        binfo.entries.push_back(entry);
        bursts[burst] = binfo;
        entry_fifo.push_back(w);
        continue;
      end
      lines = $urandom_range(1, lines_max);
      wrap  = chance(wrap_pct);
      if (wrap) lines = 2;
      tail_drop = !wrap && chance(tail_drop_pct);
      if (tail_drop) begin
        binfo.resp = AXI_RESP_SLVERR;
        if (dmode != DMODE_RELAXED) begin
          dom_hold[dom_of(id)] = 1'b1;
          if (burst < dom_fail_from[dom_of(id)]) dom_fail_from[dom_of(id)] = burst;
        end
      end
      if (chance(merge_pct) && (last_line_of_id[id] >= 0)) begin
        line = LineAddrW'(last_line_of_id[id]);
      end else if (line_pool == NumLines) begin
        line = LineAddrW'(next_line);
        next_line = (next_line + lines_max) % NumLines;
      end else begin
        line = LineAddrW'($urandom_range(line_pool - 1));
      end
      if (slow_line_grant != 0) line = (id == 0) ? '0 : LineAddrW'($urandom_range(1, line_pool - 1));
      bursts[burst] = binfo;
      for (int k = 0; k < lines; k++) begin
        ckb_wline_t w;
        ckb_wline_kind_e kind;
        kind = chance(null_pct) ? WL_NULL : WL_WRITE;
        if (tail_drop && (k == lines - 1)) kind = WL_DROP;
        entry = num_entries++;
        // a data tag may be reused only once its earlier line is visible
        while (tag_owner[entry%256] >= 0) @(posedge clk);
        w = make_line(entry, burst, id, line, kind, (k == 0), (k == lines - 1));
        if (wrap && (kind == WL_WRITE)) begin
          // upper part first, then the lower part of the same line
          w.mask = (k == 0) ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}};
          for (int b = 0; b < LineBytes; b++) begin
            w.data[8*b+:8] = w.mask[b] ? tag_byte(entry, b) : 8'd0;
            w.lpar[b] = odd_par8(w.data[8*b+:8]) ^ w.mask[b];
          end
        end
        if (kind == WL_DROP) w.resp = AXI_RESP_SLVERR;
        ents[entry] = '{
            burst,
            id,
            dom_of(id),
            (dmode != DMODE_RELAXED),
            (kind == WL_WRITE),
            line,
            w.mask,
            1'b0,
            1'b0
        };
        bursts[burst].entries.push_back(entry);
        if (kind == WL_WRITE) begin
          tag_owner[entry%256] = entry;
          dom_pend[dom_of(id)].push_back(entry);
        end
        entry_fifo.push_back(w);
        last_line_of_id[id] = int'(line);
        if (!wrap) line = LineAddrW'((int'(line) + 1) % line_pool);
      end
      while (entry_fifo.size() > 8) @(posedge clk);
    end
  endtask

  // Entries of one port keep their order. With several ports the oldest entry of a random port goes
  // next, so that the bursts of different ports interleave as the port arbiter sends them.
  function automatic ckb_wline_t take_entry();
    int k;
    k = 0;
    if (NumPorts > 1) begin
      int port;
      port = $urandom_range(NumPorts - 1);
      for (int i = 0; i < entry_fifo.size(); i++) begin
        if (int'(entry_fifo[i].port) == port) begin
          k = i;
          break;
        end
      end
    end
    take_entry = entry_fifo[k];
    entry_fifo.delete(k);
  endfunction

  // entry driver, with gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wline_valid <= 1'b0;
      wline <= '0;
    end else begin
      if (wline_valid && wline_ready) begin
        wline_valid <= 1'b0;
        if (wline.id == '0) last_id0_entry = now;
      end
      if ((!wline_valid || wline_ready) && (entry_fifo.size() != 0) && chance(valid_pct)) begin
        wline <= take_entry();
        wline_valid <= 1'b1;
      end
    end
  end


  // HOME NODE
  typedef enum int {
    OWN_NONE,
    OWN_BRIDGE,
    OWN_CPU
  } owner_e;

  owner_e owner[NumLines];
  bit snoop_out[NumLines];
  bit snoop_wait_rel[NumLines];
  int cpu_until[NumLines];

  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [TxnW-1:0] txn;
  } getown_t;

  typedef struct {
    int due;
    ckb_flit_t flit;
  } rsp_t;

  typedef struct {
    ckb_flit_t flit;
    logic [AddrBytes-1:0] apar;
  } wl_t;

  typedef struct {
    int txn;
    int sent;
    int stalls;
    bit timed;
  } snp_rec_t;

  getown_t getown_q[$];
  rsp_t rsp_q[$];
  wl_t wl_q[$];
  logic [LineW-1:0] beat_data_q[$];
  logic [LineBytes-1:0] beat_ok_q[$];
  logic [HalfW-1:0] beat0_data;
  logic [HalfBytes-1:0] beat0_par;
  logic [TxnW-1:0] beat0_txn;
  bit beat0_held;
  logic [TxnW-1:0] dat_txn_q[$];
  ckb_flit_t snp_send_q[$];
  snp_rec_t snp_rec_q[$];
  int last_wack_due;
  int rel_credit;
  int dat_credit;
  int rel_return_q[$];
  int dat_return_q[$];
  logic [7:0] memory[NumLines][LineBytes];
  int snoop_tag;
  bit grant_inflight[NumLines];
  int grant_sent_at[NumLines];
  int pend_since[NumLines];
  int pending_bound;
  bit seq_seen[NumDom];
  logic [SeqW-1:0] last_seq[NumDom];

  // bursts that may now end with SLVERR
  task automatic expose_all();
    for (int i = 0; i < 64; i++) begin
      for (int k = 0; k < b_expect[i].size(); k++) bursts[b_expect[i][k]].exposed = 1'b1;
    end
    for (int d = 0; d < NumDom; d++) dom_fail_from[d] = 0;
  endtask

  task automatic expose_line(int line);
    for (int d = 0; d < NumDom; d++) begin
      for (int k = 0; k < dom_pend[d].size(); k++) begin
        if (int'(ents[dom_pend[d][k]].line) == line) begin
          bursts[ents[dom_pend[d][k]].burst].exposed = 1'b1;
          if (ents[dom_pend[d][k]].burst < dom_fail_from[d])
            dom_fail_from[d] = ents[dom_pend[d][k]].burst;
        end
      end
    end
  endtask

  function automatic bit dom_busy(int d);
    for (int i = 0; i < 64; i++) begin
      for (int k = 0; k < b_expect[i].size(); k++) begin
        if (bursts[b_expect[i][k]].dom == d) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the home forgets the bridge when the link drops
  task automatic home_link_down();
    for (int line = 0; line < NumLines; line++) begin
      if (owner[line] == OWN_BRIDGE) owner[line] = OWN_NONE;
      if (snoop_out[line]) begin
        snoop_out[line] = 1'b0;
        snoop_wait_rel[line] = 1'b0;
        owner[line] = OWN_CPU;
        cpu_until[line] = now + 4;
      end
    end
    getown_q.delete();
    rsp_q.delete();
    wl_q.delete();
    beat_data_q.delete();
    dat_txn_q.delete();
    beat0_held = 1'b0;
    snp_send_q.delete();
    snp_rec_q.delete();
    rel_return_q.delete();
    dat_return_q.delete();
    rel_credit = 0;
    dat_credit = 0;
    for (int d = 0; d < NumDom; d++) seq_seen[d] = 1'b0;
    expose_all();
  endtask

  // check a write-line against the records, make its entries visible and return them
  task automatic apply_wline(ckb_flit_t f, logic [LineW-1:0] data, output int covered[$]);
    int newest;
    int line;
    int dom;
    bit ordered;
    logic [LineBytes-1:0] mask_union;
    covered.delete();
    line   = int'(f.addr[AddrW-1:LineOffW]);
    newest = -1;
    if (f.addr[LineOffW-1:0] != '0) fail("write-line address not line aligned");
    for (int b = 0; b < LineBytes; b++) begin
      if (f.mask[b]) begin
        int found;
        found = -1;
        for (int t = 0; t < 256; t++) begin
          if ((tag_owner[t] >= 0) && (tag_byte(
                  tag_owner[t], b
              ) == data[8*b+:8]) && (int'(ents[tag_owner[t]].line) == line) &&
                  ents[tag_owner[t]].mask[b]) begin
            found = tag_owner[t];
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "write-line %0h byte %0d carries data %0h of no pending write", line, b, data[8*b+:8]
               ));
          return;
        end
        if (found > newest) newest = found;
      end
    end
    if (newest < 0) begin
      fail("write-line with an empty mask");
      return;
    end
    dom = ents[newest].dom;
    ordered = ents[newest].ordered;
    if (ordered) begin
      for (int k = 0; k < dom_pend[dom].size(); k++) begin
        int e;
        e = dom_pend[dom][k];
        if (e > newest) break;
        if (int'(ents[e].line) != line) begin
          fail($sformatf(
               "domain %0d: write %0d (line %0h) visible before older write %0d (line %0h)",
               dom,
               newest,
               line,
               e,
               ents[e].line
               ));
        end else begin
          covered.push_back(e);
        end
      end
    end else begin
      covered.push_back(newest);
    end
    mask_union = '0;
    foreach (covered[k]) mask_union |= ents[covered[k]].mask;
    if (mask_union != f.mask)
      fail($sformatf("write-line mask %h, expected %h", f.mask, mask_union));
    for (int b = 0; b < LineBytes; b++) begin
      if (f.mask[b]) begin
        int writer;
        writer = -1;
        foreach (covered[k]) if (ents[covered[k]].mask[b]) writer = covered[k];
        if ((writer >= 0) && (data[8*b+:8] != tag_byte(writer, b))) begin
          fail($sformatf(
               "write-line %0h byte %0d from write %0d, expected %0d", line, b, data[8*b+:8], writer
               ));
        end
        memory[line][b] = data[8*b+:8];
      end
    end
    if (f.ordered != ordered) fail("write-line ordered flag");
    if (int'(f.domain) != ents[newest].id && (dmode != DMODE_PER_PORT))
      fail("write-line domain field");
    foreach (covered[k]) begin
      int e;
      e = covered[k];
      ents[e].visible = 1'b1;
      tag_owner[e%256] = -1;
      for (int j = 0; j < dom_pend[ents[e].dom].size(); j++) begin
        if (dom_pend[ents[e].dom][j] == e) begin
          dom_pend[ents[e].dom].delete(j);
          break;
        end
      end
    end
    writes_seen++;
    if (covered.size() > 1) merged_seen++;
    if ((slow_line_grant != 0) && (line == 0)) slow_line_writes++;
  endtask

  int wack_cover [int][$];  // entries completed by each write-ack, by ack number
  int wack_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready <= 1'b0;
      rel_ready <= 1'b0;
      dato_ready <= 1'b0;
      srsp_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_flit <= '0;
      snp_valid <= 1'b0;
      snp_flit <= '0;
      rel_crd <= '0;
      dat_crd <= '0;
    end else begin
      // GET-OWNERSHIP
      if (acq_valid && acq_ready && !link_down) begin
        getown_t g;
        if (acq_flit.op != OP_GET_OWN) fail("acquire channel carries another op");
        if (acq_apar != odd_par_addr(acq_flit.addr)) fail("get-ownership address parity");
        g.line = acq_flit.addr[AddrW-1:LineOffW];
        g.txn  = acq_flit.txn;
        getown_q.push_back(g);
      end
      acq_ready <= chance(acq_ready_pct) && !link_down;

      // serve get-ownerships line by line in arrival order
      for (int k = 0; k < getown_q.size(); k++) begin
        int line;
        bit older;
        line  = int'(getown_q[k].line);
        older = 1'b0;
        for (int j = 0; j < k; j++) if (int'(getown_q[j].line) == line) older = 1'b1;
        if (flushing && (int'(now) < flush_started + stall_grants)) break;
        if (!older && (owner[line] == OWN_NONE) && !snoop_out[line]) begin
          rsp_t r;
          owner[line] = OWN_BRIDGE;
          grant_inflight[line] = 1'b1;
          r.due = now + $urandom_range(grant_lat_min, grant_lat_max) + grant_extra +
              ((line == 0) ? slow_line_grant : 0);
          if (getown_count++ == slow_grant_at) r.due = now + 400;
          r.flit = '0;
          r.flit.op = OP_GRANT;
          if (chance(grant_err_pct)) begin
            // an error grant gives no ownership, so the bridge must send nothing more for it
            r.flit.err = 1'b1;
            owner[line] = OWN_NONE;
            expose_line(line);
          end
          r.flit.txn  = getown_q[k].txn;
          r.flit.addr = {getown_q[k].line, 6'd0};
          rsp_q.push_back(r);
          getown_q.delete(k);
          break;
        end
      end

      // RELEASE CLASS
      if (rel_valid && rel_ready && !link_down) begin
        int line;
        rel_credit--;
        rel_return_q.push_back(now + crd_loop);
        if (!rel_flit.rel_class) fail("release-class flag missing");
        if (rel_apar != odd_par_addr(rel_flit.addr)) fail("release-class address parity");
        line = int'(rel_flit.addr[AddrW-1:LineOffW]);
        if (rel_flit.op == OP_RELEASE) begin
          if (owner[line] != OWN_BRIDGE) fail($sformatf("release of line %0h not owned", line));
          else release_line(line);
        end else if (rel_flit.op == OP_WR_LINE) begin
          wl_t w;
          // write-lines of a domain carry consecutive sequence numbers
          if (seq_seen[rel_flit.domain] && (rel_flit.seq != 8'(last_seq[rel_flit.domain] + 1))) begin
            fail($sformatf(
                 "domain %0d write-line seq %0d after %0d",
                 rel_flit.domain,
                 rel_flit.seq,
                 last_seq[rel_flit.domain]
                 ));
          end
          seq_seen[rel_flit.domain] = 1'b1;
          last_seq[rel_flit.domain] = rel_flit.seq;
          w.flit = rel_flit;
          w.apar = rel_apar;
          wl_q.push_back(w);
        end else begin
          fail("release channel carries another op");
        end
      end
      rel_ready <= chance(rel_ready_pct) && (rel_credit > 1) && !link_down &&
          !((int'(now) >= rel_hold_from) && (int'(now) < rel_hold_to));

      // DATA OUT
      if (dato_valid && dato_ready && !link_down) begin
        dat_credit--;
        dat_return_q.push_back(now + crd_loop);
        for (int i = 0; i < HalfBytes; i++) begin
          if (dato_par[i] != odd_par8(dato_data[8*i+:8])) fail("DAT out data parity");
        end
        if (!beat0_held) begin
          if (dato_hdr.beat != 1'b0) fail("DAT out beat 1 without beat 0");
          beat0_data = dato_data;
          beat0_txn  = dato_hdr.txn;
          beat0_held = 1'b1;
        end else begin
          if (dato_hdr.beat != 1'b1) fail("DAT out beat 0 twice");
          if (dato_hdr.txn != beat0_txn) fail("DAT out beats of one line differ in txn");
          beat_data_q.push_back({dato_data, beat0_data});
          dat_txn_q.push_back(beat0_txn);
          beat0_held = 1'b0;
        end
      end
      dato_ready <= chance(dat_ready_pct) && (dat_credit > 1) && !link_down &&
          !((int'(now) >= dat_hold_from) && (int'(now) < dat_hold_to));

      // pair write-lines with their data in order
      if ((wl_q.size() != 0) && (beat_data_q.size() != 0)) begin
        wl_t w;
        logic [LineW-1:0] d;
        int line;
        int covered[$];
        rsp_t r;
        w = wl_q.pop_front();
        d = beat_data_q.pop_front();
        if (dat_txn_q.pop_front() != w.flit.txn) fail("DAT out txn differs from its write-line");
        line = int'(w.flit.addr[AddrW-1:LineOffW]);
        if (owner[line] != OWN_BRIDGE) begin
          fail($sformatf("write-line to line %0h not owned by the bridge", line));
        end
        apply_wline(w.flit, d, covered);
        if (perf_first < 0) perf_first = now;
        perf_last = now;
        release_line(line);
        r.due = (last_wack_due >= now + grant_lat_min) ? last_wack_due + 1 :
            now + $urandom_range(grant_lat_min, wack_lat_max);
        last_wack_due = r.due;
        r.flit = '0;
        r.flit.op = OP_WR_ACK;
        r.flit.txn = w.flit.txn;
        r.flit.domain = w.flit.domain;
        r.flit.seq = w.flit.seq;
        r.flit.mask = LineBytes'(wack_count);  // testbench bookkeeping only
        if (wack_count == slow_wack_at) r.due = now + 400;
        last_wack_due = r.due;
        if (chance(wack_err_pct)) begin
          r.flit.err = 1'b1;
          foreach (covered[k]) bursts[ents[covered[k]].burst].exposed = 1'b1;
        end
        foreach (covered[k]) wack_cover[wack_count].push_back(covered[k]);
        wack_count++;
        rsp_q.push_back(r);
      end

      // RESPONSES, at most one a cycle
      rsp_valid <= 1'b0;
      for (int k = 0; k < rsp_q.size() && !link_down; k++) begin
        if (rsp_q[k].due <= int'(now)) begin
          rsp_valid <= 1'b1;
          rsp_flit  <= rsp_q[k].flit;
          if (rsp_q[k].flit.op == OP_GRANT) begin
            grant_inflight[int'(rsp_q[k].flit.addr[AddrW-1:LineOffW])] = 1'b0;
            grant_sent_at[int'(rsp_q[k].flit.addr[AddrW-1:LineOffW])]  = now;
          end
          if (rsp_q[k].flit.op == OP_WR_ACK) begin
            for (int j = 0; j < wack_cover[int'(rsp_q[k].flit.mask)].size(); j++) begin
              ents[wack_cover[int'(rsp_q[k].flit.mask)][j]].acked = 1'b1;
            end
            rsp_q[k].flit.mask = '0;
            rsp_flit <= rsp_q[k].flit;
          end
          rsp_q.delete(k);
          break;
        end
      end

      // A PENDING answer promises a release-class message: it must come soon after the bridge
      // has its grant, whatever the tracker waits for.
      for (int line = 0; line < line_pool; line++) begin
        int start;
        start = (pend_since[line] > grant_sent_at[line]) ? pend_since[line] : grant_sent_at[line];
        if (snoop_wait_rel[line] && !grant_inflight[line] && !link_down &&
            (int'(now) - start == pending_bound)) begin
          fail($sformatf(
               "line %0h: no release-class message %0d cycles after PENDING", line, pending_bound));
        end
      end

      // CACHE REQUESTS AND SNOOPS
      if (chance(snoop_pct)) begin
        int line;
        line = $urandom_range(line_pool - 1);
        if ((owner[line] == OWN_BRIDGE) && !snoop_out[line]) begin
          ckb_flit_t s;
          s = '0;
          s.op = OP_SNP_INV;
          s.txn = TxnW'(snoop_tag++);
          s.addr = {LineAddrW'(line), 6'd0};
          snoop_out[line] = 1'b1;
          snp_send_q.push_back(s);
          snoops_sent++;
        end else if ((owner[line] == OWN_NONE) && !snoop_out[line]) begin
          owner[line] = OWN_CPU;
          cpu_until[line] = now + $urandom_range(2, 12);
        end
      end
      for (int line = 0; line < NumLines; line++) begin
        if ((owner[line] == OWN_CPU) && (int'(now) >= cpu_until[line])) owner[line] = OWN_NONE;
      end
      if (snp_valid && snp_ready && !link_down) begin
        snp_rec_t rec;
        rec.txn = snp_flit.txn;
        rec.sent = now;
        rec.timed = 1'b0;
        rec.stalls = 0;
        snp_rec_q.push_back(rec);
        snp_valid <= 1'b0;
      end
      if (link_down) snp_valid <= 1'b0;
      else if ((!snp_valid || snp_ready) && (snp_send_q.size() != 0)) begin
        snp_flit  <= snp_send_q.pop_front();
        snp_valid <= 1'b1;
      end
      // the bound holds while the response channel takes flits, so stalled cycles are not counted
      if (srsp_valid && !srsp_ready) begin
        for (int k = 0; k < snp_rec_q.size(); k++) snp_rec_q[k].stalls++;
      end
      if (srsp_valid && (snp_rec_q.size() != 0) && !snp_rec_q[0].timed) begin
        snp_rec_q[0].timed = 1'b1;
        // the engine's share of the six cycles at the pins is two
        if (int'(now) - snp_rec_q[0].sent - snp_rec_q[0].stalls > 2) begin
          fail($sformatf("snoop response after %0d cycles", int'(now) - snp_rec_q[0].sent));
        end
      end
      if (srsp_valid && srsp_ready && !link_down) begin
        int line;
        snp_rec_t rec;
        rec = snp_rec_q.pop_front();
        if (srsp_flit.op != OP_SNP_RSP) fail("SRSP op");
        if (int'(srsp_flit.txn) != rec.txn) fail("SRSP txn out of order");
        line = int'(srsp_flit.addr[AddrW-1:LineOffW]);
        if (!snoop_out[line]) fail("SRSP for a line without a snoop");
        if (!srsp_flit.pending) begin
          returned_seen++;
          if (owner[line] != OWN_BRIDGE) fail($sformatf("RETURNED for line %0h not owned", line));
          snoop_out[line] = 1'b0;
          owner[line] = OWN_CPU;
          cpu_until[line] = now + $urandom_range(2, 12);
        end else if (owner[line] == OWN_BRIDGE) begin
          snoop_wait_rel[line] = 1'b1;
          pend_since[line] = now;
        end else begin
          snoop_out[line] = 1'b0;
          owner[line] = OWN_CPU;
          cpu_until[line] = now + $urandom_range(2, 12);
        end
      end
      srsp_ready <= chance(srsp_ready_pct) && !link_down;

      // CREDITS
      while ((rel_return_q.size() != 0) && (rel_return_q[0] <= int'(now))) begin
        void'(rel_return_q.pop_front());
        rel_credit++;
      end
      while ((dat_return_q.size() != 0) && (dat_return_q[0] <= int'(now))) begin
        void'(dat_return_q.pop_front());
        dat_credit++;
      end
      rel_crd <= CrdW'(rel_credit);
      dat_crd <= CrdW'(dat_credit);
    end
  end

  // a release-class message ends the bridge's ownership and completes a waiting snoop
  task automatic release_line(int line);
    owner[line] = OWN_NONE;
    if (snoop_wait_rel[line]) begin
      snoop_wait_rel[line] = 1'b0;
      snoop_out[line] = 1'b0;
      owner[line] = OWN_CPU;
      cpu_until[line] = now + $urandom_range(2, 12);
    end
  endtask

  // B CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) b_ready[p] <= chance(bready_pct);
      for (int p = 0; p < NumPorts; p++) begin
        if (b_valid[p] && b_ready[p]) begin
          int id;
          int burst;
          id = p * KeyIds + int'(b_id[p]);
          if (b_expect[id].size() == 0) begin
            fail($sformatf("B for ID %0d with no burst outstanding", id));
          end else begin
            burst = b_expect[id].pop_front();
            if ((b_resp[p] != bursts[burst].resp) &&
              !(bursts[burst].exposed && (bursts[burst].resp == AXI_RESP_OKAY) &&
                (b_resp[p] == AXI_RESP_SLVERR))) begin
              fail($sformatf(
                   "burst %0d ID %0d: B %s, expected %s",
                   burst,
                   id,
                   b_resp[p].name(),
                   bursts[burst].resp.name()
                   ));
            end
            for (int k = 0; k < bursts[burst].entries.size(); k++) begin
              int e;
              e = bursts[burst].entries[k];
              if (b_resp[p] == AXI_RESP_OKAY) begin
                if (ents[e].is_write && !ents[e].acked) begin
                  fail($sformatf("burst %0d: B before write %0d is acknowledged", burst, e));
                end
              end else if (ents[e].is_write && !ents[e].visible) begin
                // an unwritten line of a failed burst never becomes visible
                tag_owner[e%256] = -1;
                for (int j = 0; j < dom_pend[ents[e].dom].size(); j++) begin
                  if (dom_pend[ents[e].dom][j] == e) begin
                    dom_pend[ents[e].dom].delete(j);
                    break;
                  end
                end
              end
            end
            if ((b_resp[p] != bursts[burst].resp) && (bursts[burst].resp == AXI_RESP_OKAY))
              failed_bursts++;
            bursts_done++;
          end
        end
      end
    end
  end

  // FAULTS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 4; i++) begin
        if (fault[i].valid) begin
          fault_seen[fault[i].code]++;
          // the engine's share of the 16 cycles from a flip to the fault outputs is 8
          if ((fault[i].code == FC_WBUF_PAR) && (int'(now) - inj_fire_at > 8)) begin
            fail($sformatf("buffer parity fault %0d cycles after the flip", int'(now) - inj_fire_at
                 ));
          end
          if (!allowed_faults[fault[i].code]) begin
            fail($sformatf("unexpected fault %s index %0d", fault[i].code.name(), fault[i].index));
          end
        end
      end
    end
  end

  // CONTROL: FLUSH, LINK, INJECTION, TICKS AND FAILED DOMAINS
  int injections_left;
  int inject_next;
  int link_down_until;

  always @(posedge clk) begin
    if (rst_n) begin
      tick <= (tick_period != 0) && ((now % tick_period) == 0);
      if ((flush_at != 0) && (int'(now) == flush_at)) begin
        flushing = 1'b1;
        flush_started = now;
        flush <= 1'b1;
        expose_all();
        if (flush_grant_err_pct != 0) grant_err_pct = flush_grant_err_pct;
      end
      if ((flush_at != 0) && (force_after != 0) && (int'(now) == flush_at + force_after)) begin
        flush_force <= 1'b1;
      end
      if (flushing && flush_done && (flush_done_at < 0)) begin
        flush_done_at = now;
        if (force_after == 0) begin
          for (int line = 0; line < NumLines; line++) begin
            if (owner[line] == OWN_BRIDGE)
              fail($sformatf("line %0h still owned after the flush", line));
          end
        end
      end
      if ((linkdown_at != 0) && (int'(now) == linkdown_at)) begin
        link_down = 1'b1;
        link_up <= 1'b0;
        link_down_until = now + linkdown_len;
        // the fatal fault of a lost link starts a flush, so lines still arriving are dropped
        if ((linkdown_len > 1000) && (flush_lag == 0)) flush <= 1'b1;
        if (flush_lag != 0) flush_due = now + flush_lag;
        home_link_down();
      end
      // the flush of a lost link starts some cycles later, and must complete without the link
      if ((flush_lag != 0) && (int'(now) == flush_due)) begin
        flushing = 1'b1;
        flush_started = now;
        flush <= 1'b1;
      end
      if (link_down && (int'(now) == link_down_until)) begin
        if ((flush_lag != 0) && (flush_done_at < 0)) fail("flush not complete without the link");
        // a long loss of the link answers every burst that was open, without the link
        if (linkdown_len > 1000) begin
          for (int i = 0; i < 64; i++) begin
            if (b_expect[i].size() != 0) begin
              fail($sformatf(
                   "ID %0d has %0d bursts open after %0d cycles without the link",
                   i,
                   b_expect[i].size(),
                   linkdown_len
                   ));
            end
          end
        end
        link_down = 1'b0;
        link_up <= 1'b1;
        link_up_at = now;
        if (linkdown_len > 1000) flush <= 1'b0;
        if (linkdown_more > 0) begin
          linkdown_more--;
          linkdown_at = now + $urandom_range(200, 900);
        end
        rel_credit = rel_pool;
        dat_credit = dat_pool;
      end
      // one-shot flips of a buffer row
      if (inj.armed && inj_fire) begin
        inj <= '0;
        inj_fired++;
        inj_fire_at = now;
        expose_all();
      end else if (!inj.armed && (injections_left > 0) && (int'(now) >= inject_next)) begin
        injections_left--;
        inject_next = now + $urandom_range(100, 600);
        inj.armed   <= 1'b1;
        inj.point   <= INJ_WBUF;
        inj.bit_idx <= 9'($urandom_range(BufRowW - 1));
      end
      // failed domains: the burst may end SLVERR, and software clears the bit once it is quiet
      dom_fail_clr <= '0;
      for (int i = 0; i < 64; i++) begin
        for (int k = 0; k < b_expect[i].size(); k++) begin
          if (dom_failed[bursts[b_expect[i][k]].dom] &&
              (b_expect[i][k] >= dom_fail_from[bursts[b_expect[i][k]].dom])) begin
            bursts[b_expect[i][k]].exposed = 1'b1;
          end
        end
      end
      for (int d = 0; d < NumDom; d++) begin
        if ((dom_failed[d] || dom_hold[d]) && !dom_busy(d)) begin
          dom_fail_clr[d] <= 1'b1;
          dom_hold[d] = 1'b0;
          dom_fail_from[d] = 1 << 30;
        end
      end
      if (obs_b.valid) obs_count++;
      if ((retry_swap != 0) && ((now % retry_swap) == 0)) begin
        retry_max <= ((now / retry_swap) % 2 == 1) ? 4'($urandom_range(2)) : 4'(retry_value);
      end
    end
  end

  // RESET IN MID-TRAFFIC
  // Bursts open at the reset are given up; the home sees the link drop and applies its rules.
  initial begin
    wait (rst_n === 1'b1);
    if (reset_at != 0) begin
      wait (int'(now) >= reset_at);
      reset_req = 1'b1;
      wait (gen_parked);
      @(negedge clk);
      rst_n = 1'b0;
      link_up = 1'b0;
      link_down = 1'b1;
      home_link_down();
      for (int i = 0; i < 64; i++) begin
        bursts_lost += b_expect[i].size();
        b_expect[i].delete();
      end
      for (int d = 0; d < NumDom; d++) begin
        dom_pend[d].delete();
        dom_hold[d] = 1'b0;
        dom_fail_from[d] = 1 << 30;
      end
      for (int t = 0; t < 256; t++) tag_owner[t] = -1;
      for (int i = 0; i < 64; i++) last_line_of_id[i] = -1;
      entry_fifo.delete();
      repeat (4) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      reset_req = 1'b0;
      // the first entry is on offer in the first cycle after the reset
      repeat (2) @(posedge clk);
      link_up = 1'b1;
      link_down = 1'b0;
      rel_credit = rel_pool;
      dat_credit = dat_pool;
    end
  end

  // SETTINGS
  task automatic settings();
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    num_bursts = 400;
    snoop_pct = 0;
    null_pct = 5;
    drop_pct = 0;
    partial_pct = 30;
    half_pct = 0;
    merge_pct = 20;
    num_ids = 4;
    line_pool = 24;
    lines_max = 3;
    valid_pct = 85;
    grant_lat_min = 4;
    perf_first = -1;
    perf_last = 0;
    grant_lat_max = 60;
    grant_extra = 0;
    slow_line_grant = 0;
    wack_lat_max = 60;
    bready_pct = 80;
    acq_ready_pct = 90;
    rel_ready_pct = 90;
    dat_ready_pct = 90;
    srsp_ready_pct = 100;
    rel_pool = 32;
    dat_pool = 64;
    crd_loop = 20;
    dmode = DMODE_PER_ID;
    grant_err_pct = 0;
    pending_bound = 200;
    wack_err_pct = 0;
    inject_count = 0;
    flush_at = 0;
    force_after = 0;
    stall_grants = 0;
    linkdown_at = 0;
    linkdown_len = 0;
    linkdown_more = 0;
    slow_grant_at = -1;
    slow_wack_at = -1;
    tick_period = 0;
    proto_test = 0;
    tail_drop_pct = 0;
    retry_value = 4;
    wrap_pct = 5;
    reset_at = 0;
    flush_lag = 0;
    flush_due = -1;
    link_up_at = -100;
    rel_hold_from = 0;
    rel_hold_to = 0;
    dat_hold_from = 0;
    dat_hold_to = 0;
    flush_grant_err_pct = 0;
    retry_swap = 0;
    allowed_faults = 0;
    required_faults = 0;
    case (test_name)
      "main":  ;
      "snoop": begin
        snoop_pct = 30;
        srsp_ready_pct = 90;
      end
      "perport": begin
        dmode = DMODE_PER_PORT;
        snoop_pct = 10;
      end
      "relaxed": begin
        dmode = DMODE_RELAXED;
        merge_pct = 0;
        snoop_pct = 10;
        drop_pct = 5;
      end
      "merge": begin
        wrap_pct = 20;
        merge_pct = 80;
        partial_pct = 80;
        num_ids = 2;
        snoop_pct = 20;
      end
      "halfmerge": begin
        // Two IDs merging half-line pieces in turn, so merges also go to a tail other than the
        // line written last, with one half partial and the other empty.
        wrap_pct = 20;
        merge_pct = 80;
        partial_pct = 90;
        half_pct = 70;
        num_ids = 2;
        snoop_pct = 10;
      end
      "stress": begin
        num_bursts = 1500;
        snoop_pct = 40;
        num_ids = 8;
        grant_lat_max = 120;
        bready_pct = 40;
        rel_ready_pct = 50;
        dat_ready_pct = 50;
        srsp_ready_pct = 70;
        crd_loop = 60;
      end
      "perf", "perf1": begin
        // one ID, full unshared lines, a 60-cycle round trip and a 60-cycle credit loop
        num_bursts = 60;
        wrap_pct = 0;
        num_ids = 1;
        line_pool = NumLines;
        lines_max = 16;
        merge_pct = 0;
        null_pct = 0;
        partial_pct = 0;
        valid_pct = 100;
        grant_lat_min = 56;
        grant_lat_max = 56;
        wack_lat_max = 56;
        bready_pct = 100;
        acq_ready_pct = 100;
        rel_ready_pct = 100;
        dat_ready_pct = 100;
        crd_loop = 60;
        if (test_name == "perf1") begin
          // one line a burst, which costs a burst slot and a B per line
          num_bursts = 500;
          lines_max  = 1;
        end
      end
      "slots": begin
        // One ID writing one line, one line a burst. Every burst merges into the tracker waiting
        // for its grant until all burst slots are taken. The next burst then waits for a slot,
        // and the tracker must still commit once granted, so that the slots are freed.
        num_bursts = 200;
        num_ids = 1;
        line_pool = 1;
        lines_max = 1;
        wrap_pct = 0;
        null_pct = 0;
        merge_pct = 0;
        grant_extra = 1500;
        bready_pct = 100;
      end
      "chain": begin
        // ID 0 writes line 0 alone, whose grant is slow, while ID 1 commits other lines and so
        // passes head tokens. Every write of ID 0 arrives before the grant, so all of them must
        // merge into the first tracker of line 0.
        num_bursts = 120;
        num_ids = 2;
        line_pool = 64;
        lines_max = 1;
        wrap_pct = 0;
        null_pct = 0;
        merge_pct = 0;
        slow_line_grant = 3000;
      end
      "retry": begin
        // few retries and many snoops, so the final get-ownership waits for the head
        retry_value = 1;
        snoop_pct = 60;
        num_ids = 2;
        merge_pct = 40;
      end
      "retry0": begin
        retry_value = 0;
        snoop_pct   = 40;
      end
      "drop": begin
        drop_pct = 3;
        tail_drop_pct = 3;
        snoop_pct = 10;
      end
      "faults": begin
        grant_err_pct = 3;
        wack_err_pct = 3;
        inject_count = 6;
        snoop_pct = 10;
        allowed_faults = (1 << FC_GRANT_ERR) | (1 << FC_WACK_ERR) | (1 << FC_WBUF_PAR);
        required_faults = allowed_faults;
      end
      "flush": begin
        flush_at   = 3000;
        snoop_pct  = 20;
        num_bursts = 2000;
      end
      "force": begin
        flush_at = 3000;
        force_after = 300;
        stall_grants = 1200;
        snoop_pct = 10;
        num_bursts = 2000;
      end
      // The fabric port reports a lost link, because only it can tell a fall of the acknowledge
      // from the bridge's own drop of its request. The engine raises no fault for it.
      "linkdown": begin
        linkdown_at = 2500;
        linkdown_len = 60;
        linkdown_more = 5;
        snoop_pct = 20;
        num_bursts = 800;
      end
      "linklong": begin
        linkdown_at = 2500;
        linkdown_len = 3000;
        snoop_pct = 20;
        num_bursts = 800;
      end
      "linkflush": begin
        // lines keep reaching trackers between the loss and its flush, and the link stays down
        linkdown_at = 2500;
        linkdown_len = 5000;
        flush_lag = 30;
        snoop_pct = 20;
        num_bursts = 800;
      end
      "waitpark": begin
        // Two IDs write one line, so the second tracker waits for the first, whose grant comes
        // long after the forced end. The waiting line must be dropped, so the flush completes.
        num_bursts = 6;
        num_ids = 2;
        line_pool = 1;
        lines_max = 1;
        wrap_pct = 0;
        null_pct = 0;
        merge_pct = 0;
        partial_pct = 0;
        grant_extra = 6000;
        flush_at = 600;
        force_after = 100;
      end
      "forcerel", "forcedat": begin
        // Credits are held back across the forced end, so written lines wait in the out queues.
        // Their bursts must not be answered before the lines have left.
        flush_at = 3000;
        force_after = 60;
        snoop_pct = 10;
        num_bursts = 2000;
        pending_bound = 800;  // a promised release waits for the credits too
        if (test_name == "forcerel") begin
          rel_hold_from = 2970;
          rel_hold_to   = 3400;
        end else begin
          dat_hold_from = 2970;
          dat_hold_to   = 3400;
        end
      end
      "forceerr": begin
        // late grants to parked trackers, all with error status
        flush_at = 3000;
        force_after = 300;
        stall_grants = 1200;
        snoop_pct = 10;
        num_bursts = 2000;
        flush_grant_err_pct = 100;
        allowed_faults = (1 << FC_GRANT_ERR);
        required_faults = allowed_faults;
      end
      "granterr": begin
        grant_err_pct = 20;
        snoop_pct = 40;
        num_ids = 8;
        allowed_faults = (1 << FC_GRANT_ERR);
        required_faults = allowed_faults;
      end
      "retryswap": begin
        // RETRY_MAX 8, lowered to 0, 1 or 2 and raised again while lines retry under snoops
        retry_value = 8;
        retry_swap = 700;
        snoop_pct = 70;
        num_ids = 2;
        line_pool = 8;
        grant_lat_max = 150;
        num_bursts = 1000;
      end
      "timeout": begin
        tick_period = 10;
        slow_grant_at = 30;
        slow_wack_at = 60;
        allowed_faults = (1 << FC_TO_GRANT) | (1 << FC_TO_WACK);
        required_faults = allowed_faults;
      end
      "reset": begin
        reset_at   = 2000;
        snoop_pct  = 30;
        num_bursts = 800;
      end
      "proto": begin
        proto_test = 1;
        num_bursts = 100;
        allowed_faults = (1 << FC_PROTO);
        required_faults = allowed_faults;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // CYCLE WATCHDOG
  // Started at time zero, so a test that hangs while entries are still generated ends as well.
  initial begin
    wait (num_bursts != 0);
    repeat (400 * num_bursts + stall_grants + 40000) @(posedge clk);
    fail($sformatf("cycle watchdog with %0d of %0d bursts answered", bursts_done, bursts_made));
    $display("wr %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    $finish;
  end

  // MAIN
  initial begin
    settings();
    rst_n = 1'b0;
    now = 0;
    errors = 0;
    link_up = 1'b0;
    flush = 1'b0;
    flush_force = 1'b0;
    dom_fail_clr = '0;
    tick = 1'b0;
    inj = '0;
    retry_max = 4'(retry_value);
    timeout_limit = (tick_period != 0) ? 8'd12 : 8'd0;
    flush_done_at = -1;
    injections_left = inject_count;
    inject_next = 500;
    dmode_vec = {NumPorts{dmode}};
    for (int p = 0; p < NumPorts; p++) begin
      weight_vec[p] = Weights[4*p+:4];
    end
    rel_credit = rel_pool;
    dat_credit = dat_pool;
    for (int t = 0; t < 256; t++) tag_owner[t] = -1;
    for (int i = 0; i < 64; i++) last_line_of_id[i] = -1;
    for (int d = 0; d < NumDom; d++) dom_fail_from[d] = 1 << 30;
    for (int l = 0; l < NumLines; l++) begin
      owner[l] = OWN_NONE;
      snoop_out[l] = 1'b0;
      snoop_wait_rel[l] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    link_up = 1'b1;
    if (proto_test != 0) begin
      // responses that no tracker or slot waits for
      rsp_t r;
      repeat (2) @(posedge clk);
      r.due = now;
      r.flit = '0;
      r.flit.op = OP_GRANT;
      r.flit.txn = 8'd1;
      rsp_q.push_back(r);
      r.flit.op  = OP_WR_ACK;
      r.flit.txn = 8'd5;
      rsp_q.push_back(r);
      repeat (10) @(posedge clk);
    end
    gen_bursts();
    fork
      begin
        wait (bursts_done + bursts_lost == bursts_made);
        repeat (200) @(posedge clk);
        if (stall_grants != 0) wait (int'(now) > flush_started + stall_grants + 300);
      end
      begin
        repeat (200 * num_bursts + 20000) @(posedge clk);
        fail($sformatf("time-out with %0d of %0d bursts answered", bursts_done, bursts_made));
      end
    join_any
    disable fork;
    if (!flush_done) fail("engine not idle at the end");
    for (int line = 0; line < NumLines; line++) begin
      if (owner[line] == OWN_BRIDGE) fail($sformatf("line %0h still owned at the end", line));
    end
    // a reset can take the report of the last B before it
    if ((obs_count != bursts_done) && !((reset_at != 0) && (obs_count + 1 == bursts_done)))
      fail($sformatf("%0d B observations for %0d B", obs_count, bursts_done));
    if (flush_at != 0) begin
      if (flush_done_at < 0) fail("flush never completed");
      else if (flush_done_at - flush_started > 4000)
        fail($sformatf("flush took %0d cycles", flush_done_at - flush_started));
      else $display("wr %s: flush done after %0d cycles", test_name, flush_done_at - flush_started);
    end
    if (fault_seen[FC_WBUF_PAR] != inj_fired) begin
      fail($sformatf("%0d flips, %0d buffer parity faults", inj_fired, fault_seen[FC_WBUF_PAR]));
    end
    for (int c = 0; c < 32; c++) begin
      if (required_faults[c] && (fault_seen[c] == 0))
        fail($sformatf("fault code %0d never raised", c));
      if (fault_seen[c] != 0)
        $display("wr %s: fault code %0d raised %0d times", test_name, c, fault_seen[c]);
    end
    if (port_idle != '1) fail("burst slots still busy at the end");
    if (slow_line_grant != 0) begin
      if (last_id0_entry + 200 > grant_sent_at[0])
        fail($sformatf("last write of ID 0 at %0d, too close to the grant of line 0 at %0d",
                       last_id0_entry, grant_sent_at[0]));
      else if (slow_line_writes != 1)
        fail($sformatf("line 0 written %0d times, expected one write-line for all of ID 0",
                       slow_line_writes));
    end
    for (int d = 0; d < NumDom; d++) begin
      if (dom_pend[d].size() != 0)
        fail($sformatf("domain %0d has %0d writes never visible", d, dom_pend[d].size()));
    end
    $display(
        "wr %s: bursts %0d (%0d failed), write-lines %0d, merged %0d, snoops %0d, returned %0d",
        test_name, bursts_done, failed_bursts, writes_seen, merged_seen, snoops_sent,
        returned_seen);
    if ((test_name == "perf") || (test_name == "perf1")) begin
      real rate;
      rate = real'(writes_seen) / real'(perf_last - perf_first + 1);
      $display(
          "wr perf: %0d lines in %0d cycles, %0.3f lines per cycle, %0.1f%% of 32 bytes per cycle",
          writes_seen, perf_last - perf_first + 1, rate, rate * 200.0);
      if (rate < 0.45) fail("full-line write rate below 90% of 32 bytes per cycle");
    end
    if (errors == 0) $display("wr %s: 1 passed, 0 failed", test_name);
    else $display("wr %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
