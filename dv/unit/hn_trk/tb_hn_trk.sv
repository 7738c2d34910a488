// Unit testbench of the transaction table with a directory model, caching agents and a memory.
`timescale 1ns / 1ps

module tb_hn_trk;
  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  localparam int NA = 4;
  localparam int Bridge = NA - 1;  // the agent that writes like an I/O bridge
  localparam int MaxLines = 64;
  localparam int RangeLine = 1000;  // line numbers from here on lie outside the served range
  localparam int NumRangeLines = 4;
  localparam int StI = 0;
  localparam int StS = 1;
  localparam int StO = 2;
  localparam int RelTrk = 63;

  // TEST SETTINGS
  string test_name;
  int num_reqs;
  int req_pct;
  int out_max;  // acquire requests an agent keeps open
  int trk_cap;
  int wb_pct;  // an owner writes back or releases a line
  int drop_pct;  // a sharer drops a line silently
  int num_lines;
  int sets_used;
  int sf_ways;
  int sf_lat;
  int sf_ready_pct;
  int snp_ready_pct;
  int snp_room_pct;  // the agent's port shows room for a snoop
  int rsp_ready_pct;
  int mrd_ready_pct;
  int mwr_ready_pct;
  int rd_lat_min;
  int rd_lat_max;
  int wr_lat_min;
  int wr_lat_max;
  int srsp_lat_max;
  int snp_lat_max;  // SNP to the agent
  int deliver_lat_max;  // grant or data to the agent, so that a snoop may overtake it
  int pending_pct;
  int kind_w[4];  // weights of read-once, read-shared, get-ownership, read-unique
  int wl_pct;  // an owner gives up a line with a write-line rather than a release
  int h10_pct;
  int range_pct;
  int rogue_pct;  // a release-class message for a line the agent does not own
  int rel_hold_pct;  // the scheduler takes no release-class message in this cycle
  int reacq_pct;  // an agent that gives up a line asks for it again at once
  int zero_mask_pct;
  int partial_pct;
  int ordered_pct;
  int mem_err_pct;
  int down_count;
  int down_agent;  // agent taken down by the scheduled link-downs, or -1 for any
  int down_first;
  int down_gap;
  int walk_len;
  int min_down;
  int tag_count;  // snoop responses with a bad tag
  int early_pct;  // a snoop held at the home is answered before it leaves
  int silent_agent;  // answers no snoop, or -1
  int tick_period;
  int snp_timeout;
  int hold_agent;  // holds back its RSP and DAT out credits in phases, or -1
  int hold_first;
  int hold_len;
  int hold_gap;
  int wait_bound;  // cycles from admission to answer allowed to the other agents, or 0
  int long_wait;  // a held answer that waited this long counts as held without bound
  int private_lines;  // lines after the shared ones that the holding agent alone asks for
  int private_pct;  // share of its requests that go to them
  bit obey_room;
  bit latency_check;
  bit seq_lines;  // every request takes a line of its own
  bit one_per_cycle_check;
  int seed_offset;
  // Scripted cases of the timed waits: one agent's answers wait for an RSP credit from cw_from on,
  // dropping for three cycles at each cycle of cw_drops, until its link goes down.
  bit directed;
  bit [NA-1:0] rel_block;  // the agent's release-class messages are not admitted
  int cw_agent;
  int cw_from;
  int cw_drops[$];
  bit cw_done;
  int timeout_at;  // cycle at which SNP_TIMEOUT is raised from 0, or -1
  int tmo_agent;  // the one timeout expected, from cycle tmo_lo to tmo_hi
  int tmo_lo;
  int tmo_hi;
  bit tmo_seen;
  int tmo_at;
  int cover_need[string];

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic adm_acq_valid;
  ckb_hn_req_t adm_acq;
  logic adm_rel_valid;
  ckb_hn_req_t adm_rel;
  logic [WrEntW-1:0] adm_rel_entry;
  logic [ReqTrkW:0] trk_free;
  logic [NA-1:0][ReqTrkW:0] trk_count;
  logic wr_free;
  logic [WrEntW-1:0] wr_free_entry;
  logic [NA-1:0][WrEntW:0] wr_count;
  logic sf_req_valid;
  ckb_hn_sf_req_t sf_req;
  logic sf_req_ready;
  logic sf_rsp_valid;
  ckb_hn_sf_rsp_t sf_rsp;
  ckb_hn_way_hold_t [NumReqTrk-1:0] way_hold;
  logic snp_valid;
  logic [AgentW-1:0] snp_agent;
  ckb_hn_snp_t snp;
  logic [NA-1:0] snp_ready;
  logic [NA-1:0] snp_room;
  logic [NA-1:0] srsp_valid;
  ckb_hn_srsp_t [NA-1:0] srsp;
  logic [NA-1:0] rsp_valid;
  ckb_hn_rsp_t [NA-1:0] rsp;
  logic [NA-1:0] rsp_ready;
  logic [NA-1:0] grant_sent;
  logic [NA-1:0] rsp_stall;
  logic [NA-1:0] rsp_wait;
  logic mrd_valid;
  ckb_hn_mem_rd_t mrd;
  logic mrd_ready;
  logic mrd_done_valid;
  logic [ReqTrkW-1:0] mrd_done_trk;
  logic [NumReqTrk-1:0] dat_wait;
  logic mwr_valid;
  ckb_hn_mem_wr_t mwr;
  logic mwr_ready;
  logic mwr_done_valid;
  ckb_hn_mem_wdone_t mwr_done;
  logic [NA-1:0] down;
  logic [NA-1:0] drained;
  logic tick;
  logic [7:0] snp_timeout_cfg;
  ckb_hn_fault_t fault;
  logic stale_event;
  logic refuse_event;
  logic rel_room;

  ckb_hn_trk #(
      .NumAgents(NA)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .adm_acq_valid_i (adm_acq_valid),
      .adm_acq_i       (adm_acq),
      .adm_rel_valid_i (adm_rel_valid),
      .adm_rel_i       (adm_rel),
      .adm_rel_entry_i (adm_rel_entry),
      .trk_free_o      (trk_free),
      .trk_count_o     (trk_count),
      .wr_free_o       (wr_free),
      .wr_free_entry_o (wr_free_entry),
      .wr_count_o      (wr_count),
      .sf_req_valid_o  (sf_req_valid),
      .sf_req_o        (sf_req),
      .sf_req_ready_i  (sf_req_ready),
      .sf_rsp_valid_i  (sf_rsp_valid),
      .sf_rsp_i        (sf_rsp),
      .way_hold_o      (way_hold),
      .snp_valid_o     (snp_valid),
      .snp_agent_o     (snp_agent),
      .snp_o           (snp),
      .snp_ready_i     (snp_ready),
      .snp_room_i      (snp_room),
      .srsp_valid_i    (srsp_valid),
      .srsp_i          (srsp),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .rsp_ready_i     (rsp_ready),
      .grant_sent_i    (grant_sent),
      .rsp_stall_i     (rsp_stall),
      .rsp_wait_i      (rsp_wait),
      .mrd_valid_o     (mrd_valid),
      .mrd_o           (mrd),
      .mrd_ready_i     (mrd_ready),
      .mrd_done_valid_i(mrd_done_valid),
      .mrd_done_trk_i  (mrd_done_trk),
      .dat_wait_i      (dat_wait),
      .mwr_valid_o     (mwr_valid),
      .mwr_o           (mwr),
      .mwr_ready_i     (mwr_ready),
      .mwr_done_valid_i(mwr_done_valid),
      .mwr_done_i      (mwr_done),
      .down_i          (down),
      .drained_o       (drained),
      .tick_i          (tick),
      .snp_timeout_i   (snp_timeout_cfg),
      .fault_o         (fault),
      .stale_event_o   (stale_event),
      .refuse_event_o  (refuse_event),
      .rel_room_o      (rel_room)
  );

  // Values of the next cycle, built with blocking assignments and driven at the end of a step
  logic adm_acq_valid_nx;
  ckb_hn_req_t adm_acq_nx;
  logic adm_rel_valid_nx;
  ckb_hn_req_t adm_rel_nx;
  logic [WrEntW-1:0] adm_rel_entry_nx;
  logic [NA-1:0] srsp_valid_nx;
  ckb_hn_srsp_t [NA-1:0] srsp_nx;
  logic mrd_done_valid_nx;
  logic [ReqTrkW-1:0] mrd_done_trk_nx;
  logic [NumReqTrk-1:0] dat_wait_nx;
  logic mwr_done_valid_nx;
  ckb_hn_mem_wdone_t mwr_done_nx;
  logic sf_rsp_valid_nx;
  ckb_hn_sf_rsp_t sf_rsp_nx;
  logic sf_req_ready_nx;
  logic mrd_ready_nx;
  logic mwr_ready_nx;
  logic [NA-1:0] snp_ready_nx;
  logic [NA-1:0] snp_room_nx;
  logic [NA-1:0] rsp_ready_nx;
  logic [NA-1:0] grant_sent_nx;
  logic [NA-1:0] rsp_stall_nx;
  logic [NA-1:0] rsp_wait_nx;
  logic [NA-1:0] down_nx;
  logic tick_nx;

  // CLOCK
  initial clk = 1'b0;
  always #1 clk = !clk;

  int now;
  int errors;
  int cov[string];

  function automatic bit chance(int pct);
    return (int'($urandom_range(99)) < pct);
  endfunction

  function automatic int rand_in(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Failures are printed as they happen and raised as one error at the end, so that the summary
  // is printed on every simulator.
  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR [%0d] %s", now, msg);
  endfunction

  // ERROR LIMIT
  // A run that has gone wrong stops early, so that a broken design does not fill the disk with logs.
  localparam int unsigned ErrorLimit = 200;

  initial begin
    wait (errors >= ErrorLimit);
    $display("hn_trk %s: 0 passed, 1 failed (stopped at %0d errors)", test_name, errors);
    $fatal(1, "hn_trk %s stopped at the error limit", test_name);
  end

  int trace_req = -1;  // +trace=N prints the life of request N
  int trace_msg = -1;  // +mtrace=N, of release-class message N

  function automatic void trace(int id, string msg);
    if (id == trace_req) $display("TRACE [%0d] request %0d: %s", now, id, msg);
  endfunction

  function automatic void count(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  // LINES
  // Line n lies in set n mod sets_used, so that a few sets fill up.
  function automatic logic [LineAddrW-1:0] line_addr(int n);
    logic [LineAddrW-1:0] laddr;
    if (n >= RangeLine) begin
      laddr = '0;
      laddr[LineAddrW-1] = 1'b1;
      laddr[SetW+7:SetW] = 8'(n - RangeLine + 1);
      return laddr;
    end
    laddr = '0;
    laddr[SetW-1:0] = SetW'(n % sets_used);
    laddr[SetW+7:SetW] = 8'(n / sets_used + 1);
    return laddr;
  endfunction

  function automatic int line_of(logic [LineAddrW-1:0] laddr);
    if (laddr[LineAddrW-1]) return RangeLine + int'(laddr[SetW+7:SetW]) - 1;
    return (int'(laddr[SetW+7:SetW]) - 1) * sets_used + int'(laddr[SetW-1:0]);
  endfunction

  function automatic int set_of(logic [LineAddrW-1:0] laddr);
    return int'(laddr[SetW-1:0]);
  endfunction

  function automatic bit is_read(ckb_hn_kind_e kind);
    return (kind == KIND_RD_ONCE) || (kind == KIND_RD_SHARED) || (kind == KIND_RD_UNIQUE);
  endfunction

  // RECORDS
  typedef struct {
    int agent;
    ckb_hn_kind_e kind;
    int txn;
    int line;
    logic [LineAddrW-1:0] laddr;
    bit range_err;
    int adm_at;  // cycle it is presented to the table, -1 while queued at the port
    int trk;
    bit started;
    bit finished;  // the line is free for the next transaction
    bit answered;
    bit aborted;  // its agent went down before the answer
    bit superseded;  // aborted, and a later transaction of its line has started
    bit dead;  // aborted, and its link has come back, so its tracker has ended
    bit chained;  // an earlier request of its line was still open at its admission
    int decided_at;
    int value_at_decision;
    bit owner_at_decision;  // the requester was the recorded owner when decided
    bit wait_open;  // SFR_WAIT seen, no SFR_APPLIED from its agent since
    int acq_count;
    bit first_done;  // its first SF_ACQ gave SFR_DONE
    bit isolated;  // no other admission within a few cycles of its own
    int ev;  // eviction record that serves it
    bit in_snoop;
    int ready_at;  // its read data could have left, held back by its agent's credits
    bit delivered;  // its grant or read data has left the table
  } req_t;

  typedef struct {
    int agent;
    bit is_wl;
    int line;
    logic [LineAddrW-1:0] laddr;
    int txn;
    int version;
    logic [LineBytes-1:0] mask;
    bit ordered;
    int domain;
    int seq;
    bit data_err;
    bit range_err;
    bit rogue;
    int entry;
    int adm_at;
    bit issued;
    bit resolved;
    bit exp_err;
    bit exp_skip;
    bit dropped;
    bit mem_done;
    bit mem_err;
    int applied_at;
    int done_at;
  } msg_t;

  typedef struct {
    int req;  // request tracker served
    int trk;
    logic [LineAddrW-1:0] vaddr;
    int way;
    int created_at;
    bit started;
    bit finished;
    bit abandoned;
  } ev_t;

  // Snoops of one tracker tag since its SFR_SNOOP or SF_EVICT result
  typedef struct {
    bit active;
    logic [LineAddrW-1:0] laddr;
    logic [NA-1:0] exp;
    logic [NA-1:0] sent;
    logic [NA-1:0] ret;
    logic [NA-1:0] pend;
    logic [NA-1:0] downed;  // snooped or to be snooped, and its agent went down
    logic [NA-1:0] pend_other;  // PENDING from an agent that was not the owner in view
    bit owner_v;
    int owner;
    bit owner_pending;
    int orig_owner;
    int opened_at;
  } ctx_t;

  req_t reqs[int];
  msg_t msgs[int];
  ev_t evs[int];
  ctx_t ctx[NumTrk];
  int num_req_made;
  int num_msg_made;
  int num_ev_made;
  int trk_req[NumReqTrk];
  int tag_ev[NumEvTrk];
  int line_active[int];  // transaction running on a line: request id, or -(eviction id) - 2
  int line_reqs[int][$];  // requests of a line in admission order
  int line_evs[int][$];

  // AGENTS
  int ag_state[NA][MaxLines];
  int ag_ver[NA][MaxLines];
  int ag_acq[NA][MaxLines];
  bit ag_snooped[NA][MaxLines];
  int ag_rel_out[NA][MaxLines];
  bit ag_rogue[NA][MaxLines];
  int ag_txn[NA];
  int ag_open[NA];
  int seq_next[NA][4];
  int acq_q[NA][$];
  int rel_q[NA][$];

  typedef struct {
    int due;
    int tag;
    logic [LineAddrW-1:0] laddr;
  } snp_item_t;

  typedef struct {
    int due;
    int tag;
    logic [LineAddrW-1:0] laddr;
    bit pending;
  } srsp_item_t;

  typedef struct {
    int due;
    int req;
    int value;
  } dlv_item_t;

  snp_item_t snp_in[NA][$];
  bit early[NumTrk][NA];  // answered while still held at the home
  int early_hold[NA];  // cycles the agent still holds SNP ready low
  srsp_item_t srsp_out[NA][$];
  dlv_item_t dlv_q[NA][$];
  int version_next;
  int tags_left;

  // SCHEDULER
  int acq_rr;
  int last_adm_at = -100;
  int last_adm_req = -1;
  int rel_rr;
  bit wl_last;
  int adm_acq_req;  // request presented this cycle, or -1
  int adm_rel_msg;
  int rel_glob[$];  // admitted release-class messages in admission order, not yet resolved
  int mwr_exp[$];  // write-lines in admission order, not yet on the memory port
  int ack_exp[NA][$];
  bit wr_count_loose[NA];  // old entries of a link-down still drain without write-acks
  int ent_msg[NumWrEnt];
  bit refused[NA][NumDom];

  // DIRECTORY MODEL
  bit dir_v[NumSets][NumWays];
  logic [LineAddrW-1:0] dir_l[NumSets][NumWays];
  logic [NA-1:0] dir_p[NumSets][NumWays];
  bit dir_ov[NumSets][NumWays];
  int dir_o[NumSets][NumWays];
  int victim_rr;

  typedef struct {
    int due;
    ckb_hn_sf_rsp_t rsp;
    int set;  // way it names stays busy until the table shows its hold
  } sf_item_t;

  sf_item_t sf_q[$];
  sf_item_t sf_last;  // result presented in the cycle being observed
  int sf_last_at;
  int walk_end[NA];
  int down_at[NA];
  bit link_down[NA];  // value driven on down_i in the cycle being prepared
  int up_at[NA];  // cycle the link came back; the port admits nothing in the first cycles
  bit down_req[NA];
  int down_next;
  int downs_done;
  int last_value[int];  // version applied last to a line
  int mem_value[int];
  int applied_list[int][$];  // write-lines of a line in application order

  // MEMORY MODEL
  typedef struct {
    int due;
    int req;
    int trk;
    int value;
  } rd_item_t;

  typedef struct {
    int due;
    int msg;
  } wr_item_t;

  rd_item_t rd_q[$];
  wr_item_t wr_q[$];
  int wr_last_due;

  // COUNTS
  int stale_exp[NA];
  int stale_seen;
  int stale_fault_seen[NA];
  int refuse_exp;
  int refuse_seen;
  int fault_seen[HnNumFaultCodes];
  int tag_fault_exp[NA];
  int tag_fault_seen[NA];
  int tmo_fault_seen[NA];
  int lat_max;
  int lat_count;
  int drain_max;

  // SETTINGS
  task automatic settings();
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("trace=%d", trace_req));
    void'($value$plusargs("mtrace=%d", trace_msg));
    num_reqs = 600;
    req_pct = 20;
    out_max = 6;
    trk_cap = 16;
    wb_pct = 3;
    drop_pct = 1;
    num_lines = 24;
    sets_used = 4;
    sf_ways = 8;
    sf_lat = 4;
    sf_ready_pct = 90;
    snp_ready_pct = 90;
    snp_room_pct = 100;
    rsp_ready_pct = 90;
    mrd_ready_pct = 90;
    mwr_ready_pct = 90;
    rd_lat_min = 8;
    rd_lat_max = 30;
    wr_lat_min = 8;
    wr_lat_max = 40;
    srsp_lat_max = 6;
    snp_lat_max = 4;
    deliver_lat_max = 6;
    pending_pct = 20;
    kind_w = '{20, 30, 30, 20};
    wl_pct = 70;
    h10_pct = 0;
    range_pct = 0;
    rogue_pct = 0;
    rel_hold_pct = 0;
    reacq_pct = 0;
    zero_mask_pct = 0;
    partial_pct = 0;
    ordered_pct = 0;
    mem_err_pct = 0;
    down_count = 0;
    down_agent = -1;
    down_first = 2000;
    down_gap = 1500;
    walk_len = 60;
    min_down = 20;
    tag_count = 0;
    early_pct = 0;
    silent_agent = -1;
    tick_period = 0;
    snp_timeout = 0;
    hold_agent = -1;
    hold_first = 0;
    hold_len = 0;
    hold_gap = 1;
    wait_bound = 0;
    long_wait = 128;
    private_lines = 0;
    private_pct = 0;
    obey_room = 1'b1;
    latency_check = 1'b0;
    seq_lines = 1'b0;
    one_per_cycle_check = 1'b0;
    seed_offset = 0;
    directed = 1'b0;
    rel_block = '0;
    cw_agent = -1;
    cw_from = 0;
    cw_done = 1'b0;
    timeout_at = -1;
    tmo_agent = -1;
    tmo_lo = 0;
    tmo_hi = 0;
    tmo_seen = 1'b0;
    case (test_name)
      "basic": begin
        num_reqs = 300;
        num_lines = 48;
        req_pct = 10;
        cover_need["grant"] = 20;
        cover_need["read_data"] = 40;
      end
      "latency": begin
        num_reqs = 60;
        num_lines = 60;
        sets_used = 16;
        req_pct = 1;
        kind_w = '{0, 0, 100, 0};
        wb_pct = 0;
        sf_ready_pct = 100;
        snp_ready_pct = 100;
        rsp_ready_pct = 100;
        mrd_ready_pct = 100;
        mwr_ready_pct = 100;
        latency_check = 1'b1;
        seq_lines = 1'b1;
        cover_need["latency_measured"] = 10;
      end
      "chain": begin
        num_reqs = 800;
        num_lines = 3;
        sets_used = 1;
        req_pct = 40;
        out_max = 8;
        cover_need["chained_start"] = 100;
        cover_need["snoop_pending_owner"] = 5;
      end
      "snoop": begin
        num_reqs = 400;
        num_lines = 4;
        req_pct = 15;
        kind_w = '{10, 60, 25, 5};
        drop_pct = 0;
        snp_ready_pct = 100;
        one_per_cycle_check = 1'b1;
        cover_need["snoop_all_others"] = 3;
        cover_need["pending_after_applied"] = 1;
      end
      "h5": begin
        num_reqs = 600;
        num_lines = 8;
        req_pct = 5;
        wb_pct = 20;
        kind_w = '{10, 30, 40, 20};
        wr_lat_min = 30;
        wr_lat_max = 60;
        rel_hold_pct = 85;
        reacq_pct = 80;
        cover_need["h5_wait"] = 5;
        cover_need["h5_wake"] = 5;
      end
      "evict": begin
        num_reqs = 800;
        num_lines = 16;
        sets_used = 2;
        sf_ways = 2;
        req_pct = 25;
        cover_need["victim"] = 30;
        cover_need["victim_line_active"] = 1;
        cover_need["handover"] = 30;
        cover_need["evict_snoop"] = 10;
      end
      "hn1": begin
        num_reqs = 500;
        num_lines = 6;
        sets_used = 1;
        sf_ways = 1;
        req_pct = 20;
        wb_pct = 0;
        drop_pct = 0;
        kind_w = '{0, 40, 40, 20};
        pending_pct = 0;
        cover_need["evict_pending_owner"] = 5;
        cover_need["applied_during_evict"] = 5;
      end
      "full": begin
        num_reqs = 800;
        num_lines = 12;
        sets_used = 1;
        sf_ways = 2;
        req_pct = 40;
        out_max = 8;
        wb_pct = 1;
        cover_need["full"] = 5;
      end
      "writes": begin
        num_reqs = 600;
        num_lines = 12;
        req_pct = 25;
        kind_w = '{10, 20, 50, 20};
        wb_pct = 8;
        rogue_pct = 3;
        zero_mask_pct = 10;
        partial_pct = 30;
        ordered_pct = 80;
        cover_need["stale"] = 5;
        cover_need["zero_mask"] = 5;
        cover_need["wack"] = 100;
        cover_need["wr_count_acks_queued"] = 10;
      end
      "h10": begin
        num_reqs = 500;
        num_lines = 12;
        req_pct = 25;
        kind_w = '{10, 20, 50, 20};
        wb_pct = 8;
        h10_pct = 10;
        ordered_pct = 0;
        cover_need["h10"] = 10;
      end
      "h11": begin
        num_reqs = 500;
        num_lines = 12;
        req_pct = 25;
        kind_w = '{10, 20, 50, 20};
        wb_pct = 8;
        h10_pct = 10;
        rogue_pct = 2;
        ordered_pct = 100;
        down_count = 3;
        down_agent = Bridge;
        down_first = 700;
        down_gap = 400;
        cover_need["h11"] = 2;
        cover_need["refusal_cleared"] = 1;
      end
      "memorder": begin
        num_reqs = 600;
        num_lines = 4;
        req_pct = 25;
        wb_pct = 10;
        kind_w = '{40, 40, 10, 10};
        wr_lat_min = 40;
        wr_lat_max = 80;
        rd_lat_min = 2;
        rd_lat_max = 6;
        cover_need["read_waited_for_write"] = 10;
      end
      "linkdown": begin
        num_reqs = 1200;
        num_lines = 10;
        req_pct = 25;
        wb_pct = 5;
        down_count = 10;
        down_first = 300;
        down_gap = 250;
        srsp_lat_max = 30;
        rsp_ready_pct = 30;
        snp_ready_pct = 50;
        cover_need["down_snoop_out"] = 2;
        cover_need["down_aborted"] = 5;
      end
      "early_answer": begin
        num_reqs = 400;
        num_lines = 8;
        req_pct = 15;
        kind_w = '{10, 40, 40, 10};
        snp_ready_pct = 70;
        early_pct = 30;
        cover_need["early_answer"] = 20;
        cover_need["answered_in_slice"] = 10;
      end
      "tag": begin
        num_reqs = 600;
        num_lines = 10;
        req_pct = 20;
        tag_count = 3;
        cover_need["tag_fault"] = 2;
      end
      "timeout": begin
        num_reqs = 400;
        num_lines = 8;
        req_pct = 20;
        silent_agent = 1;
        tick_period = 4;
        snp_timeout = 10;
        cover_need["timeout_fault"] = 1;
      end
      "hold", "hold_never", "hold_alone": begin
        // Releases only, so that the write-acks of the holding agent keep no write entry.
        num_reqs = 1500;
        num_lines = 8;
        req_pct = 6;
        wb_pct = 2;
        wl_pct = 0;
        kind_w = '{10, 30, 40, 20};
        tick_period = 4;
        snp_timeout = 16;
        hold_agent = 1;
        hold_first = 400;
        hold_len = 2000;
        hold_gap = 2600;
        wait_bound = 1000;
        cover_need["hold_timeout_grant"] = 1;
        cover_need["hold_timeout_read"] = 1;
        // Here nearly every held answer has a later request behind it, so its agent's link goes
        // down well before the answer could count as held long.
        // A timeout of 0 lets every held answer and the requests behind it wait out the hold.
        if (test_name == "hold_never") begin
          snp_timeout = 0;
          wait_bound = 0;
          cover_need.delete("hold_timeout_grant");
          cover_need.delete("hold_timeout_read");
          cover_need["held_answer_long"] = 20;
        end
        // On lines of its own its answers wait out every hold, and nobody else waits for them.
        if (test_name == "hold_alone") begin
          private_lines = 4;
          private_pct = 100;
          cover_need.delete("hold_timeout_grant");
          cover_need.delete("hold_timeout_read");
          cover_need["held_answer_long"] = 10;
        end
      end
      "range": begin
        num_reqs = 500;
        num_lines = 12;
        req_pct = 20;
        range_pct = 8;
        wb_pct = 5;
        cover_need["range_read"] = 5;
        cover_need["range_grant"] = 5;
        cover_need["range_wline"] = 5;
      end
      "random_a", "random_b", "random_c": begin
        num_reqs = 2500;
        num_lines = 20;
        sets_used = 2;
        sf_ways = 4;
        req_pct = 30;
        out_max = 8;
        trk_cap = 12;
        wb_pct = 6;
        h10_pct = 3;
        range_pct = 2;
        rogue_pct = 1;
        zero_mask_pct = 5;
        partial_pct = 20;
        ordered_pct = 70;
        sf_ready_pct = 80;
        snp_ready_pct = 70;
        snp_room_pct = 80;
        rsp_ready_pct = 70;
        mrd_ready_pct = 80;
        mwr_ready_pct = 80;
        srsp_lat_max = 12;
        down_count = 4;
        down_first = 500;
        down_gap = 500;
        tick_period = 16;
        snp_timeout = 200;
        seed_offset = (test_name == "random_a") ? 11 : (test_name == "random_b") ? 23 : 37;
        rel_hold_pct = 20;
        reacq_pct = 10;
        cover_need["victim"] = 10;
      end
      "owner_timeout", "owner_drop", "owner_never", "h5_timeout", "h5_drop", "h5_never",
      "set_timeout", "set_drop", "set_never", "h5_set_timeout", "evict_owner_timeout":
      directed_settings();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // Every scripted case makes agent 1 the agent that others wait on, and the waits hold from
  // cycle 400 on, well after their requests are in place. SNP_TIMEOUT is 24 ticks of 2 cycles.
  task automatic directed_settings();
    int restart;
    directed = 1'b1;
    req_pct = 0;
    wb_pct = 0;
    drop_pct = 0;
    pending_pct = 0;
    wl_pct = 100;
    num_lines = 12;
    sf_ready_pct = 100;
    snp_ready_pct = 100;
    rsp_ready_pct = 100;
    mrd_ready_pct = 100;
    mwr_ready_pct = 100;
    tick_period = 2;
    snp_timeout = 24;
    cw_agent = 1;
    cw_from = 400;
    tmo_agent = 1;
    restart = cw_from;
    cover_need["directed_timeout"] = 1;
    case (test_name)
      "owner_timeout", "owner_drop", "owner_never", "evict_owner_timeout": begin
        num_reqs = 2;
        rel_block[1] = 1'b1;
        if (test_name == "evict_owner_timeout") sf_ways = 1;
      end
      "h5_timeout", "h5_drop", "h5_never": begin
        num_reqs = 3;
        rel_block[1] = 1'b1;
      end
      "h5_set_timeout": begin
        num_reqs = 5;
        rel_block[1] = 1'b1;
        sf_ways = 2;
      end
      default: begin
        // The grants of agent 1 stay at its port throughout, and only its credit wait drops.
        num_reqs = 3;
        sf_ways = 2;
        hold_agent = 1;
        hold_first = 0;
        hold_len = 1000000;
        hold_gap = 1000000;
      end
    endcase
    case (test_name)
      "owner_drop", "h5_drop", "set_drop": begin
        cw_drops = '{430, 460, 490};
        restart = 493;  // the end of the last drop
      end
      default: ;
    endcase
    tmo_lo = restart + (snp_timeout - 1) * tick_period;
    tmo_hi = restart + (snp_timeout + 1) * tick_period + 16;
    case (test_name)
      "owner_never", "h5_never", "set_never": begin
        snp_timeout = 0;
        timeout_at = 1200;
        tmo_lo = timeout_at;
        tmo_hi = timeout_at + 16;
      end
      default: ;
    endcase
  endtask

  // DIRECTORY MODEL
  function automatic logic [NA-1:0] masked_agents();
    return down;
  endfunction

  function automatic bit way_busy(int set, int way, int skip_trk);
    for (int t = 0; t < NumReqTrk; t++) begin
      if ((t != skip_trk) && way_hold[t].valid && (int'(way_hold[t].set) == set) &&
          (int'(way_hold[t].way) == way))
        return 1'b1;
    end
    foreach (sf_q[i]) begin
      if (sf_q[i].rsp.way_valid && (sf_q[i].set == set) && (int'(sf_q[i].rsp.way) == way))
        return 1'b1;
    end
    if (sf_last_at == now && sf_last.rsp.way_valid && sf_last.set == set &&
        int'(sf_last.rsp.way) == way)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic int dir_find(logic [LineAddrW-1:0] laddr);
    int set = set_of(laddr);
    for (int w = 0; w < sf_ways; w++) begin
      if (dir_v[set][w] && (dir_l[set][w] == laddr)) return w;
    end
    return -1;
  endfunction

  function automatic bit dir_empty(int set, int way);
    logic [NA-1:0] m = masked_agents();
    return ((dir_p[set][way] & ~m) == '0) && !(dir_ov[set][way] && !m[dir_o[set][way]]);
  endfunction

  function automatic void dir_final(int set, int way, ckb_hn_kind_e kind, int agent);
    logic [NA-1:0] m = masked_agents();
    if (m[agent]) return;
    case (kind)
      KIND_RD_SHARED: begin
        dir_ov[set][way] = 1'b0;
        dir_p[set][way][agent] = 1'b1;
      end
      KIND_GET_OWN, KIND_RD_UNIQUE: begin
        dir_ov[set][way] = 1'b1;
        dir_o[set][way]  = agent;
        dir_p[set][way]  = '0;
      end
      default: ;
    endcase
  endfunction

  function automatic ckb_hn_sf_rsp_t sf_eval(ckb_hn_sf_req_t op);
    ckb_hn_sf_rsp_t r;
    logic [NA-1:0] m;
    logic [NA-1:0] pres;
    logic [NA-1:0] holders;
    bit ov;
    int set;
    int way;
    int agent;
    m = masked_agents();
    set = set_of(op.laddr);
    agent = int'(op.agent);
    r = '0;
    r.op = op.op;
    r.trk = op.trk;
    r.agent = op.agent;
    r.laddr = op.laddr;
    case (op.op)
      SF_ACQ: begin
        way = dir_find(op.laddr);
        if (way >= 0) begin
          pres = dir_p[set][way] & ~m;
          ov = dir_ov[set][way] && !m[dir_o[set][way]];
          r.hit = 1'b1;
          r.way = WayW'(way);
          r.sharers = ckb_hn_agents_t'(pres);
          r.owner_valid = ov;
          r.owner = AgentW'(dir_o[set][way]);
          holders = '0;
          if (ov && (dir_o[set][way] != agent)) holders[dir_o[set][way]] = 1'b1;
          if (!is_read(op.kind) || (op.kind == KIND_RD_UNIQUE)) begin
            if ((op.kind == KIND_GET_OWN) || (op.kind == KIND_RD_UNIQUE)) begin
              holders = holders | pres;
              holders[agent] = 1'b0;
            end
          end
          if ((op.kind != KIND_RD_ONCE) && ov && (dir_o[set][way] == agent) && !m[agent]) begin
            r.res = SFR_WAIT;
            r.way_valid = 1'b1;
          end else if (holders != '0) begin
            r.res = SFR_SNOOP;
            r.way_valid = 1'b1;
          end else begin
            r.res = SFR_DONE;
            r.way_valid = 1'b1;
            dir_final(set, way, op.kind, agent);
          end
        end else if ((op.kind == KIND_RD_ONCE) || m[agent]) begin
          r.res = SFR_DONE;
        end else begin
          int free_way = -1;
          int idle_way = -1;
          for (int w = 0; w < sf_ways; w++) begin
            if (free_way < 0 && (!dir_v[set][w] || dir_empty(set, w)) && !way_busy(set, w, -1))
              free_way = w;
          end
          if (free_way >= 0) begin
            dir_v[set][free_way] = 1'b1;
            dir_l[set][free_way] = op.laddr;
            dir_p[set][free_way] = '0;
            dir_ov[set][free_way] = 1'b0;
            dir_final(set, free_way, op.kind, agent);
            r.res = SFR_DONE;
            r.way = WayW'(free_way);
            r.way_valid = 1'b1;
          end else begin
            for (int k = 0; k < sf_ways; k++) begin
              int w = (victim_rr + k) % sf_ways;
              if (idle_way < 0 && dir_v[set][w] && !way_busy(set, w, -1)) idle_way = w;
            end
            if (idle_way >= 0) begin
              victim_rr = (idle_way + 1) % sf_ways;
              r.res = SFR_VICTIM;
              r.way = WayW'(idle_way);
              r.way_valid = 1'b1;
              r.victim_laddr = dir_l[set][idle_way];
              r.sharers = ckb_hn_agents_t'(dir_p[set][idle_way] & ~m);
              r.owner_valid = dir_ov[set][idle_way] && !m[dir_o[set][idle_way]];
              r.owner = AgentW'(dir_o[set][idle_way]);
            end else begin
              r.res = SFR_FULL;
            end
          end
        end
      end
      SF_REL: begin
        way = dir_find(op.laddr);
        r.res = SFR_STALE;
        if (way >= 0) begin
          r.hit = 1'b1;
          r.way = WayW'(way);
          if (dir_ov[set][way] && (dir_o[set][way] == agent) && !m[agent]) begin
            r.res = SFR_APPLIED;
            dir_ov[set][way] = 1'b0;
            if (dir_empty(set, way) && !way_busy(set, way, -1)) begin
              dir_v[set][way] = 1'b0;
              r.freed = 1'b1;
            end
          end
        end
      end
      SF_FINAL: begin
        r.res = SFR_DONE;
        if (op.way_valid) begin
          way = int'(op.way);
          r.way = op.way;
          if (dir_v[set][way] && (dir_l[set][way] == op.laddr)) begin
            dir_p[set][way] = dir_p[set][way] & ~NA'(op.returned);
            if (dir_ov[set][way] && op.returned[dir_o[set][way]]) dir_ov[set][way] = 1'b0;
          end else begin
            dir_v[set][way] = 1'b1;
            dir_l[set][way] = op.laddr;
            dir_p[set][way] = '0;
            dir_ov[set][way] = 1'b0;
          end
          dir_final(set, way, op.kind, agent);
          if (dir_empty(set, way) && !way_busy(set, way, int'(op.trk))) begin
            dir_v[set][way] = 1'b0;
            r.freed = 1'b1;
          end
        end
      end
      SF_EVICT: begin
        r.res = SFR_DONE;
        way = int'(op.way);
        r.way = op.way;
        r.victim_laddr = dir_l[set][way];
        r.sharers = ckb_hn_agents_t'(dir_p[set][way] & ~m);
        r.owner_valid = dir_ov[set][way] && !m[dir_o[set][way]];
        r.owner = AgentW'(dir_o[set][way]);
        if (!dir_v[set][way] || (dir_l[set][way] != op.laddr))
          fail($sformatf("SF_EVICT of line %0h finds way %0d of set %0d holding another line",
                         op.laddr, way, set));
      end
      default: ;
    endcase
    return r;
  endfunction

  // Agent a's copy must be recorded, and no other agent may hold a copy that conflicts with it
  function automatic void check_copy(int a, int line, int state);
    logic [LineAddrW-1:0] laddr = line_addr(line);
    int set = set_of(laddr);
    int way = dir_find(laddr);
    for (int b = 0; b < NA; b++) begin
      if (b == a || link_down[b]) continue;
      if (state == StO && ag_state[b][line] != StI)
        fail($sformatf("agent %0d owns line %0d while agent %0d holds it", a, line, b));
      if (state == StS && ag_state[b][line] == StO)
        fail($sformatf("agent %0d shares line %0d while agent %0d owns it", a, line, b));
    end
    if (way < 0) begin
      fail($sformatf("agent %0d holds line %0d, which has no directory entry", a, line));
    end else if (state == StO && !(dir_ov[set][way] && dir_o[set][way] == a)) begin
      fail($sformatf("agent %0d owns line %0d, which the directory does not record", a, line));
    end else if (state == StS && !dir_p[set][way][a] && !(dir_ov[set][way] && dir_o[set][way] == a))
    begin
      fail($sformatf("agent %0d shares line %0d, which the directory does not record", a, line));
    end
  endfunction

  // AGENT ACTIONS
  function automatic void send_msg(int a, int line, bit is_wl, bit rogue);
    msg_t m;
    m.agent = a;
    m.is_wl = is_wl;
    m.line = line;
    m.laddr = line_addr(line);
    m.txn = ag_txn[a];
    ag_txn[a] = (ag_txn[a] + 1) % 256;
    m.version = (line < MaxLines) ? ag_ver[a][line] : 0;
    m.mask = '1;
    m.ordered = 1'b0;
    m.domain = 0;
    m.seq = 0;
    m.data_err = 1'b0;
    m.range_err = (line >= RangeLine);
    m.rogue = rogue;
    m.entry = -1;
    m.adm_at = -1;
    m.issued = 1'b0;
    m.resolved = 1'b0;
    m.exp_err = 1'b0;
    m.exp_skip = 1'b0;
    m.dropped = 1'b0;
    m.mem_done = 1'b0;
    m.mem_err = 1'b0;
    m.applied_at = -1;
    m.done_at = -1;
    if (is_wl) begin
      if (chance(zero_mask_pct)) m.mask = '0;
      else if (chance(partial_pct)) m.mask = {$urandom, $urandom};
      if (a == Bridge && chance(ordered_pct)) begin
        m.ordered = 1'b1;
        m.domain = rand_in(0, 3);
        m.seq = seq_next[a][m.domain];
        seq_next[a][m.domain] = (m.seq + 1) % 256;
      end
      m.data_err = chance(h10_pct);
    end
    msgs[num_msg_made] = m;
    rel_q[a].push_back(num_msg_made);
    num_msg_made++;
    if (line < MaxLines) begin
      ag_rel_out[a][line]++;
      if (rogue) ag_rogue[a][line] = 1'b1;
    end
  endfunction

  function automatic void new_request(int a, int want = -1, int kind = -1);
    req_t r;
    int line;
    int pick;
    int total;
    int tries;
    if (kind >= 0) begin
      line = want;
      r.kind = ckb_hn_kind_e'(kind);
    end else if (want >= 0) begin
      line = want;
      if (ag_rogue[a][line]) return;
      r.kind = (ag_state[a][line] == StS) ? KIND_GET_OWN : (chance(50) ? KIND_GET_OWN : KIND_RD_SHARED);
    end else if (chance(range_pct)) begin
      line = RangeLine + rand_in(0, NumRangeLines - 1);
      if (chance(30)) begin
        send_msg(a, line, 1'b1, 1'b0);
        count("range_wline");
        return;
      end
      r.kind = chance(50) ? KIND_GET_OWN : (chance(50) ? KIND_RD_ONCE : KIND_RD_SHARED);
    end else begin
      if (seq_lines) begin
        if (num_req_made >= num_lines) return;
        line = num_req_made;
      end
      tries = 0;
      do begin
        if (!seq_lines) line = rand_in(0, num_lines - 1);
        if (a == hold_agent && private_lines > 0 && chance(private_pct))
          line = num_lines + rand_in(0, private_lines - 1);
        tries++;
      end while ((ag_acq[a][line] >= 0 || ag_rogue[a][line] || ag_state[a][line] == StO) &&
                 tries < 8 && !seq_lines);
      if (ag_acq[a][line] >= 0 || ag_rogue[a][line] || ag_state[a][line] == StO) return;
      if (chance(rogue_pct) && ag_state[a][line] == StI && ag_rel_out[a][line] == 0) begin
        send_msg(a, line, chance(50), 1'b1);
        count("rogue");
        return;
      end
      total = kind_w[0] + kind_w[1] + kind_w[2] + kind_w[3];
      if (total == 0) return;
      pick = rand_in(0, total - 1);
      if (pick < kind_w[0]) r.kind = KIND_RD_ONCE;
      else if (pick < kind_w[0] + kind_w[1]) r.kind = KIND_RD_SHARED;
      else if (pick < kind_w[0] + kind_w[1] + kind_w[2]) r.kind = KIND_GET_OWN;
      else r.kind = KIND_RD_UNIQUE;
      if (a == Bridge && kind_w[2] != 0) r.kind = chance(80) ? KIND_GET_OWN : KIND_RD_ONCE;
      if (ag_state[a][line] == StS && r.kind == KIND_RD_SHARED) r.kind = KIND_GET_OWN;
    end
    r.agent = a;
    r.txn = ag_txn[a];
    ag_txn[a] = (ag_txn[a] + 1) % 256;
    r.line = line;
    r.laddr = line_addr(line);
    r.range_err = (line >= RangeLine);
    r.adm_at = -1;
    r.trk = -1;
    r.started = 1'b0;
    r.finished = 1'b0;
    r.answered = 1'b0;
    r.aborted = 1'b0;
    r.superseded = 1'b0;
    r.dead = 1'b0;
    r.chained = 1'b0;
    r.decided_at = -1;
    r.value_at_decision = 0;
    r.owner_at_decision = 1'b0;
    r.wait_open = 1'b0;
    r.acq_count = 0;
    r.first_done = 1'b0;
    r.isolated = 1'b0;
    r.ev = -1;
    r.in_snoop = 1'b0;
    r.ready_at = -1;
    r.delivered = 1'b0;
    reqs[num_req_made] = r;
    acq_q[a].push_back(num_req_made);
    if (line < MaxLines) begin
      ag_acq[a][line] = num_req_made;
      ag_snooped[a][line] = 1'b0;
    end
    ag_open[a]++;
    num_req_made++;
  endfunction

  function automatic void give_up(int a, int line);
    send_msg(a, line, chance(wl_pct), 1'b0);
    ag_state[a][line] = StI;
    if (chance(reacq_pct) && ag_acq[a][line] < 0 && num_req_made < num_reqs) begin
      new_request(a, line);
      count("reacquire");
    end
  endfunction

  // A snoop reaches agent a
  function automatic void agent_snoop(int a, snp_item_t s);
    srsp_item_t o;
    int line = line_of(s.laddr);
    int req;
    bit pending;
    if (a == silent_agent) return;
    req = ag_acq[a][line];
    if (ag_state[a][line] == StO) begin
      pending = 1'b1;
      give_up(a, line);
    end else begin
      if (req >= 0) ag_snooped[a][line] = 1'b1;
      ag_state[a][line] = StI;
      if (ag_rel_out[a][line] > 0) pending = 1'b1;
      else if (req >= 0 && (reqs[req].kind == KIND_GET_OWN || reqs[req].kind == KIND_RD_UNIQUE))
        pending = 1'b1;
      else pending = chance(pending_pct);
    end
    o.due = now + rand_in(1, srsp_lat_max);
    if (srsp_out[a].size() != 0 && srsp_out[a][$].due > o.due) o.due = srsp_out[a][$].due;
    o.tag = s.tag;
    o.laddr = s.laddr;
    o.pending = pending;
    srsp_out[a].push_back(o);
  endfunction

  // A grant or read data reaches its agent
  function automatic void agent_deliver(int a, dlv_item_t d);
    req_t r = reqs[d.req];
    int line = r.line;
    bit snooped;
    if (line >= MaxLines) return;
    snooped = ag_snooped[a][line];
    ag_acq[a][line] = -1;
    ag_snooped[a][line] = 1'b0;
    case (r.kind)
      KIND_GET_OWN, KIND_RD_UNIQUE: begin
        if (r.kind == KIND_RD_UNIQUE && d.value != last_value[line])
          fail($sformatf("read-unique of line %0d by agent %0d got version %0d, last applied %0d",
                         line, a, d.value, last_value[line]));
        ag_ver[a][line] = ++version_next;
        if (!snooped) check_copy(a, line, StO);
        ag_state[a][line] = StO;
        if (snooped) begin
          give_up(a, line);
          count("a2_give_up");
        end
      end
      KIND_RD_SHARED: begin
        if (!snooped) begin
          if (d.value != last_value[line])
            fail($sformatf("read-shared of line %0d by agent %0d got version %0d, last applied %0d",
                           line, a, d.value, last_value[line]));
          check_copy(a, line, StS);
          ag_state[a][line] = StS;
        end else begin
          count("a1_use_once");
        end
      end
      default: ;
    endcase
  endfunction

  // CREDIT HOLD
  // The holding agent takes no RSP flit and no read data in its hold phases.
  function automatic int hold_start(int at);
    if (hold_agent < 0 || at < hold_first) return -1;
    return hold_first + ((at - hold_first) / hold_gap) * hold_gap;
  endfunction

  function automatic bit holding(int a);
    int start = hold_start(now);
    return (a == hold_agent) && !link_down[a] && (start >= 0) && (now < start + hold_len);
  endfunction

  // The cycle from which answer i of agent a waits for its credits in this hold phase, or -1 when
  // it does not wait
  function automatic int held_from(int i, int a, int phase);
    int from;
    if (reqs[i].agent != a || reqs[i].adm_at < 0 || reqs[i].aborted || reqs[i].delivered ||
        reqs[i].decided_at < 0)
      return -1;
    if (is_read(reqs[i].kind) && reqs[i].ready_at < 0) return -1;
    from = is_read(reqs[i].kind) ? reqs[i].ready_at : reqs[i].decided_at;
    return (from < phase) ? phase : from;
  endfunction

  // An answer timeout is allowed once a decided answer of the agent has waited for its credits
  // for the timeout, with a later request of its line admitted behind it all that time.
  function automatic bit held_timeout_ok(int a, output bit is_rd);
    int need = (snp_timeout - 1) * tick_period;
    int phase = hold_start(now);
    is_rd = 1'b0;
    if (snp_timeout == 0 || a != hold_agent || phase < 0 || now > phase + hold_len + 8) return 1'b0;
    foreach (reqs[i]) begin
      int from = held_from(i, a, phase);
      if (from < 0) continue;
      foreach (reqs[j]) begin
        int since = from;
        if (reqs[j].line != reqs[i].line || reqs[j].adm_at <= reqs[i].adm_at || reqs[j].started)
          continue;
        if (reqs[j].adm_at > since) since = reqs[j].adm_at;
        if (now - since >= need) begin
          is_rd = is_read(reqs[i].kind);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A later request of the line that waits behind a held answer sees the agent's link go down
  // within the timeout, one tick and the fault's pipeline.
  localparam int HeldSlack = 16;
  bit late_told[int];  // requests already reported as waiting too long

  function automatic void check_held_late();
    int bound = (snp_timeout + 1) * tick_period + HeldSlack;
    int phase = hold_start(now);
    if (snp_timeout == 0 || !holding(hold_agent)) return;
    foreach (reqs[i]) begin
      int from = held_from(i, hold_agent, phase);
      if (from < 0 || reqs[i].range_err) continue;
      foreach (reqs[j]) begin
        int since = from;
        if (reqs[j].line != reqs[i].line || reqs[j].adm_at <= reqs[i].adm_at ||
            reqs[j].answered || reqs[j].aborted || late_told.exists(j))
          continue;
        if (reqs[j].adm_at > since) since = reqs[j].adm_at;
        if (now - since > bound) begin
          late_told[j] = 1'b1;
          fail($sformatf("request %0d waits %0d cycles behind the held %s of request %0d %s", j,
                         now - since, is_read(reqs[i].kind) ? "read data" : "grant", i,
                         "with no timeout"));
        end
      end
    end
  endfunction

  function automatic void check_wait(int id);
    if (wait_bound == 0 || reqs[id].agent == hold_agent || reqs[id].aborted) return;
    if (now - reqs[id].adm_at > wait_bound)
      fail($sformatf("request %0d of agent %0d answered %0d cycles after admission", id,
                     reqs[id].agent, now - reqs[id].adm_at));
  endfunction

  // LINK-DOWN
  function automatic void take_down(int a);
    link_down[a] = 1'b1;
    if (a == cw_agent) cw_done = 1'b1;
    down_at[a] = now;
    walk_end[a] = now + walk_len;
    foreach (reqs[i]) begin
      if (reqs[i].agent == a && reqs[i].adm_at >= 0 && !reqs[i].answered && !reqs[i].aborted) begin
        reqs[i].aborted = 1'b1;
        reqs[i].wait_open = 1'b0;
        trace(i, "aborted");
        count("down_aborted");
      end
    end
    for (int i = 0; i < acq_q[a].size(); i++) reqs.delete(acq_q[a][i]);
    acq_q[a].delete();
    for (int i = 0; i < rel_q[a].size(); i++) msgs.delete(rel_q[a][i]);
    rel_q[a].delete();
    for (int i = 0; i < ack_exp[a].size(); i++) msgs[ack_exp[a][i]].dropped = 1'b1;
    ack_exp[a].delete();
    wr_count_loose[a] = 1'b1;
    for (int line = 0; line < MaxLines; line++) begin
      ag_state[a][line] = StI;
      ag_acq[a][line] = -1;
      ag_snooped[a][line] = 1'b0;
      ag_rel_out[a][line] = 0;
      ag_rogue[a][line] = 1'b0;
    end
    for (int t = 0; t < NumTrk; t++) begin
      if (ctx[t].active && (ctx[t].exp[a] || ctx[t].sent[a]) && !(ctx[t].ret[a] || ctx[t].pend[a]))
        ctx[t].downed[a] = 1'b1;
      if (ctx[t].active && ctx[t].sent[a] && !(ctx[t].ret[a] || ctx[t].pend[a]))
        count("down_snoop_out");
      if (ctx[t].active && ctx[t].owner_v && ctx[t].owner == a) begin
        ctx[t].owner_pending = 1'b0;
        ctx[t].downed[a] = 1'b1;
      end
    end
    ag_open[a] = 0;
    snp_in[a].delete();
    srsp_out[a].delete();
    dlv_q[a].delete();
  endfunction

  function automatic void walk_finish(int a);
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < sf_ways; w++) begin
        if (!dir_v[s][w]) continue;
        dir_p[s][w][a] = 1'b0;
        if (dir_ov[s][w] && dir_o[s][w] == a) dir_ov[s][w] = 1'b0;
      end
    end
  endfunction

  // LINE ORDER
  // A transaction starts on its line only when every earlier one there has finished.
  function automatic void start_req(int id);
    int line = reqs[id].line;
    reqs[id].started = 1'b1;
    if (line_active.exists(line)) begin
      int act = line_active[line];
      if (act >= 0 && act != id) begin
        if (reqs[act].aborted) reqs[act].superseded = 1'b1;
        else if (!reqs[act].finished)
          fail($sformatf("request %0d starts on line %0d while request %0d runs there", id, line,
                         act));
      end else if (act < -1) begin
        if (!evs[-act-2].finished)
          fail($sformatf("request %0d starts on line %0d during an eviction", id, line));
      end
    end
    for (int i = 0; i < line_reqs[line].size(); i++) begin
      int o = line_reqs[line][i];
      if (o == id) break;
      if (!reqs.exists(o)) continue;
      if (!reqs[o].started && !reqs[o].aborted)
        fail($sformatf("request %0d on line %0d starts before request %0d admitted earlier", id,
                       line, o));
      if (reqs[o].aborted && !reqs[o].finished) reqs[o].superseded = 1'b1;
    end
    if (line_evs.exists(line)) for (int i = 0; i < line_evs[line].size(); i++) begin
      int e = line_evs[line][i];
      if (evs[e].created_at < reqs[id].adm_at && evs[e].started && !evs[e].finished)
        fail($sformatf("request %0d starts on line %0d before the eviction ahead of it ends", id,
                       line));
    end
    if (reqs[id].chained) count("chained_start");
    line_active[line] = id;
  endfunction

  function automatic void start_ev(int e);
    int line = line_of(evs[e].vaddr);
    evs[e].started = 1'b1;
    if (line_active.exists(line)) begin
      int act = line_active[line];
      if (act >= 0) begin
        if (reqs[act].aborted) reqs[act].superseded = 1'b1;
        else if (!reqs[act].finished)
          fail($sformatf("eviction of line %0d starts while request %0d runs there", line, act));
      end
    end
    for (int i = 0; i < line_reqs[line].size(); i++) begin
      int o = line_reqs[line][i];
      if (!reqs.exists(o)) continue;
      if (reqs[o].adm_at <= evs[e].created_at) begin
        if (!reqs[o].finished && !reqs[o].aborted)
          fail($sformatf("eviction of line %0d starts before request %0d admitted earlier", line,
                         o));
        if (reqs[o].aborted) reqs[o].superseded = 1'b1;
      end else if (reqs[o].started) begin
        fail($sformatf("request %0d admitted after the eviction of line %0d started before it", o,
                       line));
      end
    end
    line_active[line] = -e - 2;
  endfunction

  function automatic void finish_req(int id);
    int line = reqs[id].line;
    reqs[id].finished = 1'b1;
    for (int i = 0; i < line_reqs[line].size(); i++) begin
      if (line_reqs[line][i] == id) begin
        line_reqs[line].delete(i);
        break;
      end
    end
  endfunction

  function automatic void check_op_from(int id, string what);
    if (reqs[id].superseded) fail($sformatf("%s of request %0d after a later one started", what, id));
    if (reqs[id].aborted && down_at[reqs[id].agent] < 0)
      fail($sformatf("%s of request %0d after its link came back", what, id));
  endfunction

  // SNOOP CONTEXTS
  function automatic void ctx_open(int tag, logic [LineAddrW-1:0] laddr, logic [NA-1:0] exp,
                                   bit owner_v, int owner);
    ctx[tag].active = 1'b1;
    ctx[tag].laddr = laddr;
    ctx[tag].exp = exp;
    ctx[tag].sent = '0;
    ctx[tag].ret = '0;
    ctx[tag].pend = '0;
    ctx[tag].pend_other = '0;
    for (int a = 0; a < NA; a++) ctx[tag].downed[a] = exp[a] && link_down[a];
    ctx[tag].opened_at = now;
    if ($countones(exp) == NA - 1) count("snoop_all_others");
    ctx[tag].owner_v = owner_v;
    ctx[tag].owner = owner;
    ctx[tag].owner_pending = 1'b0;
    ctx[tag].orig_owner = owner_v ? owner : -1;
  endfunction

  // The SF_FINAL of a tracker may come only once every snoop is answered and no owner wait is left
  function automatic void ctx_final(int tag, ckb_hn_agents_t returned, bit quiet);
    logic [NA-1:0] open;
    logic [NA-1:0] ret;
    if (!ctx[tag].active) return;
    ret = NA'(returned);
    open = ctx[tag].sent & ~(ctx[tag].ret | ctx[tag].pend | ctx[tag].downed);
    if (open != '0) fail($sformatf("SF_FINAL of tag %0d with snoops %b unanswered", tag, open));
    if (!quiet && ((ctx[tag].exp & ~ctx[tag].sent & ~ctx[tag].downed) != '0))
      fail($sformatf("SF_FINAL of tag %0d before snooping %b", tag,
                     ctx[tag].exp & ~ctx[tag].sent & ~ctx[tag].downed));
    if (!quiet && ctx[tag].owner_pending)
      fail($sformatf("SF_FINAL of tag %0d while its owner %0d has not released", tag,
                     ctx[tag].owner));
    if ((ctx[tag].ret & ~ret) != '0)
      fail($sformatf("SF_FINAL of tag %0d leaves out returned agents %b", tag,
                     ctx[tag].ret & ~ret));
    if ((ret & ~(ctx[tag].ret | ctx[tag].downed | ctx[tag].pend_other)) != '0)
      fail($sformatf("SF_FINAL of tag %0d names agents %b that did not return", tag,
                     ret & ~(ctx[tag].ret | ctx[tag].downed | ctx[tag].pend_other)));
    if (ctx[tag].owner_pending && ret[ctx[tag].owner])
      fail($sformatf("SF_FINAL of tag %0d clears owner %0d, whose release is still to come", tag,
                     ctx[tag].owner));
    ctx[tag].active = 1'b0;
  endfunction

  // FILTER OPERATIONS
  function automatic int find_req_for_acq(ckb_hn_sf_req_t op);
    foreach (reqs[i]) begin
      if (reqs[i].adm_at >= 0 && reqs[i].trk < 0 && !reqs[i].range_err && !reqs[i].answered &&
          !reqs[i].dead &&
          reqs[i].agent == int'(op.agent) && reqs[i].kind == op.kind && reqs[i].laddr == op.laddr)
        return i;
    end
    return -1;
  endfunction

  function automatic void sf_accept(ckb_hn_sf_req_t op);
    ckb_hn_sf_rsp_t r;
    sf_item_t item;
    int t = int'(op.trk);
    int id;
    case (op.op)
      SF_ACQ: begin
        if (t >= NumReqTrk) begin
          fail($sformatf("SF_ACQ with tracker %0d", t));
          return;
        end
        id = trk_req[t];
        if (id >= 0 && reqs.exists(id) && !reqs[id].answered && reqs[id].started && !reqs[id].dead &&
            !reqs[id].superseded && reqs[id].kind == op.kind && reqs[id].laddr == op.laddr &&
            reqs[id].agent == int'(op.agent) && !(reqs[id].aborted && find_req_for_acq(op) >= 0))
        begin
          if (reqs[id].kind != op.kind || reqs[id].laddr != op.laddr ||
              reqs[id].agent != int'(op.agent))
            fail($sformatf("SF_ACQ of tracker %0d does not match its request %0d", t, id));
          if (reqs[id].wait_open) fail($sformatf("request %0d asks again before H5 ends", id));
          reqs[id].acq_count++;
          if (reqs[id].ev >= 0 && !evs[reqs[id].ev].started) evs[reqs[id].ev].abandoned = 1'b1;
          if (reqs[id].ev >= 0 && evs[reqs[id].ev].started && !evs[reqs[id].ev].finished)
            fail($sformatf("request %0d asks again while its eviction runs", id));
          reqs[id].ev = -1;
          check_op_from(id, "SF_ACQ");
        end else begin
          if (id >= 0 && reqs.exists(id) && !reqs[id].finished && !reqs[id].answered &&
              !reqs[id].aborted)
            fail($sformatf("tracker %0d takes a new request while request %0d is open", t, id));
          id = find_req_for_acq(op);
          if (id < 0) begin
            fail($sformatf("SF_ACQ of tracker %0d for line %0h matches no admitted request", t,
                           op.laddr));
            return;
          end
          reqs[id].trk = t;
          reqs[id].acq_count = 1;
          trk_req[t] = id;
          check_op_from(id, "SF_ACQ");
          start_req(id);
        end
      end
      SF_FINAL: begin
        if (t >= NumReqTrk || trk_req[t] < 0 || !reqs.exists(trk_req[t])) begin
          fail($sformatf("SF_FINAL from tracker %0d, which runs no request", t));
          return;
        end
        id = trk_req[t];
        check_op_from(id, "SF_FINAL");
        if (reqs[id].ev >= 0 && evs[reqs[id].ev].started && !evs[reqs[id].ev].finished) begin
          int e = reqs[id].ev;
          int etag = evs[e].trk;
          bit quiet = reqs[id].aborted;
          if (op.laddr != reqs[id].laddr || int'(op.way) != evs[e].way || !op.way_valid)
            fail($sformatf("hand-over of tracker %0d names line %0h way %0d", t, op.laddr,
                           op.way));
          if (op.kind != reqs[id].kind && !(quiet && op.kind == KIND_RD_ONCE))
            fail($sformatf("hand-over of tracker %0d with kind %0d", t, op.kind));
          if (!quiet && op.kind == KIND_RD_ONCE)
            fail($sformatf("hand-over of tracker %0d records nothing", t));
          ctx_final(etag, op.returned, 1'b0);
          if (dir_v[set_of(op.laddr)][op.way] &&
              dir_l[set_of(op.laddr)][op.way] != evs[e].vaddr)
            fail($sformatf("way %0d of the eviction of line %0h was taken by line %0h", op.way,
                           evs[e].vaddr, dir_l[set_of(op.laddr)][op.way]));
          count("handover");
        end else begin
          if (!reqs[id].in_snoop) fail($sformatf("SF_FINAL of request %0d without snoops", id));
          if (op.laddr != reqs[id].laddr) fail($sformatf("SF_FINAL of request %0d, wrong line", id));
          if (op.kind != reqs[id].kind && !(reqs[id].aborted && op.kind == KIND_RD_ONCE))
            fail($sformatf("SF_FINAL of request %0d with kind %0d", id, op.kind));
          if (op.way_valid && (!dir_v[set_of(op.laddr)][op.way] ||
                               dir_l[set_of(op.laddr)][op.way] != op.laddr))
            fail($sformatf("SF_FINAL of request %0d at a way that lost its line", id));
          ctx_final(t, op.returned, reqs[id].aborted);
        end
      end
      SF_EVICT: begin
        int e = -1;
        if (t < NumReqTrk || t >= NumTrk) begin
          fail($sformatf("SF_EVICT with tag %0d", t));
          return;
        end
        // A way is given to one requester at a time, so an older result for the same way was
        // dropped by a requester that found no eviction tracker free.
        foreach (evs[i]) begin
          if (!evs[i].started && !evs[i].abandoned && evs[i].vaddr == op.laddr &&
              evs[i].way == int'(op.way)) begin
            if (e >= 0) evs[e].abandoned = 1'b1;
            e = i;
          end
        end
        if (e < 0) begin
          fail($sformatf("SF_EVICT of line %0h way %0d without a victim result", op.laddr, op.way));
          return;
        end
        evs[e].trk = t;
        tag_ev[t-NumReqTrk] = e;
        start_ev(e);
      end
      SF_REL: begin
        int m = -1;
        if (t != RelTrk) fail($sformatf("SF_REL with tracker field %0d", t));
        foreach (rel_glob[i]) begin
          if (m < 0 && !msgs[rel_glob[i]].issued && !msgs[rel_glob[i]].range_err) m = rel_glob[i];
        end
        if (m < 0 || msgs[m].agent != int'(op.agent) || msgs[m].laddr != op.laddr ||
            (msgs[m].is_wl != (op.kind == KIND_WR_LINE))) begin
          fail($sformatf("SF_REL of agent %0d line %0h out of admission order", op.agent,
                         op.laddr));
          return;
        end
        msgs[m].issued = 1'b1;
      end
      default: ;
    endcase
    if (op.op != SF_REL && op.op != SF_EVICT && int'(op.trk) < NumReqTrk && trk_req[op.trk] >= 0)
      trace(trk_req[op.trk], $sformatf("op %0d trk %0d kind %0d", op.op, op.trk, op.kind));
    r = sf_eval(op);
    if (op.op != SF_REL && op.op != SF_EVICT && int'(op.trk) < NumReqTrk && trk_req[op.trk] >= 0)
      trace(trk_req[op.trk], $sformatf("result %0d way %0d", r.res, r.way));
    item.due = now + sf_lat;
    item.rsp = r;
    item.set = set_of(op.laddr);
    sf_q.push_back(item);
  endfunction

  // Resolution of the oldest release-class message, as the table applies it
  function automatic void resolve_msg(int m, ckb_hn_sf_res_e res);
    int a = msgs[m].agent;
    bit err;
    msgs[m].resolved = 1'b1;
    if (msgs[m].line < MaxLines) begin
      if (ag_rel_out[a][msgs[m].line] > 0) ag_rel_out[a][msgs[m].line]--;
      if (msgs[m].rogue) ag_rogue[a][msgs[m].line] = 1'b0;
    end
    if (!msgs[m].range_err && res == SFR_STALE) begin
      stale_exp[a]++;
      count("stale");
    end
    if (!msgs[m].is_wl) return;
    err = msgs[m].range_err || (res == SFR_STALE) || msgs[m].data_err;
    if (msgs[m].ordered && refused[a][msgs[m].domain]) begin
      refuse_exp++;
      err = 1'b1;
      count("h11");
    end
    if (msgs[m].data_err && res == SFR_APPLIED) count("h10");
    if (msgs[m].ordered && err) refused[a][msgs[m].domain] = 1'b1;
    msgs[m].exp_err = err;
    msgs[m].exp_skip = err || (msgs[m].mask == '0);
    if (m == trace_msg)
      $display("TRACE [%0d] message %0d: agent %0d line %0d res %0d ordered %0d dom %0d err %0d",
               now, m, a, msgs[m].line, res, msgs[m].ordered, msgs[m].domain, err);
    if (!err && msgs[m].mask == '0) count("zero_mask");
    if (!msgs[m].exp_skip) begin
      msgs[m].applied_at = now;
      last_value[msgs[m].line] = msgs[m].version;
      applied_list[msgs[m].line].push_back(m);
    end
  endfunction

  function automatic void resolve_range_heads();
    while (rel_glob.size() != 0 && msgs[rel_glob[0]].range_err) begin
      resolve_msg(rel_glob[0], SFR_STALE);
      void'(rel_glob.pop_front());
    end
  endfunction

  // Results as the table sees them
  function automatic void sf_deliver(ckb_hn_sf_rsp_t r);
    int t = int'(r.trk);
    int id;
    logic [NA-1:0] exp;
    case (r.op)
      SF_REL: begin
        int m;
        resolve_range_heads();
        if (rel_glob.size() == 0) begin
          fail("SF_REL result with no message");
          return;
        end
        m = rel_glob.pop_front();
        resolve_msg(m, r.res);
        if (r.res == SFR_APPLIED) begin
          foreach (reqs[i]) begin
            if (reqs[i].wait_open && reqs[i].laddr == r.laddr && reqs[i].agent == int'(r.agent)) begin
              reqs[i].wait_open = 1'b0;
              count("h5_wake");
            end
          end
          for (int k = 0; k < NumTrk; k++) begin
            if (ctx[k].active && ctx[k].laddr == r.laddr && ctx[k].owner_v &&
                ctx[k].owner == int'(r.agent)) begin
              ctx[k].owner_v = 1'b0;
              ctx[k].owner_pending = 1'b0;
              if (k >= NumReqTrk) count("applied_during_evict");
            end
          end
        end
      end
      SF_ACQ: begin
        id = trk_req[t];
        if (id < 0 || !reqs.exists(id)) return;
        case (r.res)
          SFR_DONE: begin
            reqs[id].first_done = (reqs[id].acq_count == 1);
            reqs[id].decided_at = now;
            reqs[id].value_at_decision = last_value[reqs[id].line];
            reqs[id].owner_at_decision = r.hit && r.owner_valid && int'(r.owner) == reqs[id].agent;
            if (reqs[id].kind == KIND_GET_OWN && !reqs[id].aborted) finish_req(id);
          end
          SFR_SNOOP: begin
            exp = '0;
            if (r.owner_valid && int'(r.owner) != reqs[id].agent) exp[r.owner] = 1'b1;
            if (reqs[id].kind == KIND_GET_OWN || reqs[id].kind == KIND_RD_UNIQUE)
              exp = exp | NA'(r.sharers);
            exp[reqs[id].agent] = 1'b0;
            ctx_open(t, r.laddr, exp, r.owner_valid, int'(r.owner));
            reqs[id].in_snoop = 1'b1;
          end
          SFR_WAIT: begin
            reqs[id].wait_open = !link_down[reqs[id].agent];
            count("h5_wait");
          end
          SFR_VICTIM: begin
            ev_t e;
            e.req = id;
            e.trk = -1;
            e.vaddr = r.victim_laddr;
            e.way = int'(r.way);
            e.created_at = now;
            e.started = 1'b0;
            e.finished = 1'b0;
            e.abandoned = 1'b0;
            evs[num_ev_made] = e;
            line_evs[line_of(r.victim_laddr)].push_back(num_ev_made);
            reqs[id].ev = num_ev_made;
            num_ev_made++;
            count("victim");
            // a request of the victim's line is running, without a way held yet (or in H5)
            if (line_active.exists(line_of(r.victim_laddr)) && line_active[line_of(r.victim_laddr)] >= 0 &&
                !reqs[line_active[line_of(r.victim_laddr)]].finished)
              count("victim_line_active");
          end
          SFR_FULL: count("full");
          default: ;
        endcase
      end
      SF_FINAL: begin
        id = trk_req[t];
        if (id < 0 || !reqs.exists(id)) return;
        reqs[id].decided_at = now;
        reqs[id].value_at_decision = last_value[reqs[id].line];
        reqs[id].in_snoop = 1'b0;
        if (reqs[id].ev >= 0 && evs[reqs[id].ev].started && !evs[reqs[id].ev].finished) begin
          int e = reqs[id].ev;
          evs[e].finished = 1'b1;
          if (line_active.exists(line_of(evs[e].vaddr)) &&
              line_active[line_of(evs[e].vaddr)] == -e - 2)
            line_active.delete(line_of(evs[e].vaddr));
        end
        if (reqs[id].kind == KIND_GET_OWN && !reqs[id].aborted) finish_req(id);
      end
      SF_EVICT: begin
        int e = tag_ev[t-NumReqTrk];
        exp = NA'(r.sharers);
        if (r.owner_valid) exp[r.owner] = 1'b1;
        ctx_open(t, evs[e].vaddr, exp, r.owner_valid, int'(r.owner));
        if (exp != '0) count("evict_snoop");
      end
      default: ;
    endcase
  endfunction

  // SNOOPS AND RESPONSES
  function automatic void snp_taken(int a, ckb_hn_snp_t s);
    int tag = int'(s.tag);
    snp_item_t item;
    if (tag >= NumTrk || !ctx[tag].active) begin
      fail($sformatf("snoop with tag %0d, which has no snoop to send", tag));
      return;
    end
    if (s.laddr != ctx[tag].laddr) fail($sformatf("snoop of tag %0d with the wrong line", tag));
    if (down[a] && now > down_at[a] + 2)
      fail($sformatf("snoop to agent %0d while its link is down", a));
    if (!ctx[tag].exp[a] || ctx[tag].sent[a])
      fail($sformatf("snoop of tag %0d to agent %0d, not a holder to snoop", tag, a));
    ctx[tag].sent[a] = 1'b1;
    if (early[tag][a]) begin
      early[tag][a] = 1'b0;
      return;
    end
    if (link_down[a]) return;
    item.due = now + rand_in(1, snp_lat_max);
    item.tag = tag;
    item.laddr = s.laddr;
    snp_in[a].push_back(item);
  endfunction

  function automatic void srsp_sent(int a, srsp_item_t o);
    int tag = o.tag;
    if (tag >= NumTrk || !ctx[tag].active) return;
    if (early[tag][a]) count("answered_in_slice");
    if (o.pending) begin
      ctx[tag].pend[a] = 1'b1;
      if (ctx[tag].owner_v && ctx[tag].owner == a) begin
        ctx[tag].owner_pending = 1'b1;
        count("snoop_pending_owner");
        if (tag >= NumReqTrk) count("evict_pending_owner");
      end else begin
        ctx[tag].pend_other[a] = 1'b1;
        if (ctx[tag].orig_owner == a) count("pending_after_applied");
      end
    end else begin
      ctx[tag].ret[a] = 1'b1;
    end
  endfunction

  // MEMORY
  function automatic void mrd_taken(ckb_hn_mem_rd_t m);
    int id = -1;
    rd_item_t item;
    foreach (reqs[i]) begin
      if (id < 0 && reqs[i].adm_at >= 0 && !reqs[i].answered && !reqs[i].dead &&
          reqs[i].agent == int'(m.agent) &&
          reqs[i].txn == int'(m.txn) && is_read(reqs[i].kind))
        id = i;
    end
    if (id < 0) begin
      fail($sformatf("memory read for agent %0d txn %0d, which waits for none", m.agent, m.txn));
      return;
    end
    if (reqs[id].trk < 0) reqs[id].trk = int'(m.trk);
    if (reqs[id].trk != int'(m.trk))
      fail($sformatf("memory read of request %0d names tracker %0d", id, m.trk));
    if (m.laddr != reqs[id].laddr || m.apar != line_apar(reqs[id].laddr))
      fail($sformatf("memory read of request %0d with the wrong address", id));
    if (m.err != reqs[id].range_err) fail($sformatf("memory read of request %0d, err %0d", id, m.err));
    if (reqs[id].aborted && now > down_at[reqs[id].agent] + 4)
      fail($sformatf("memory read of request %0d after its link went down", id));
    if (!reqs[id].range_err) begin
      if (reqs[id].decided_at < 0) fail($sformatf("memory read of request %0d before its decision", id));
      if (applied_list.exists(reqs[id].line))
      for (int i = 0; i < applied_list[reqs[id].line].size(); i++) begin
        int w = applied_list[reqs[id].line][i];
        if (msgs[w].applied_at < reqs[id].decided_at && !msgs[w].mem_done)
          fail($sformatf("memory read of line %0d before the write applied at %0d is answered",
                         reqs[id].line, msgs[w].applied_at));
        if (msgs[w].applied_at < reqs[id].decided_at && msgs[w].done_at > reqs[id].decided_at)
          count("read_waited_for_write");
      end
      if (!reqs[id].aborted && !reqs[id].owner_at_decision &&
          mem_value[reqs[id].line] != reqs[id].value_at_decision)
        fail($sformatf("memory read of line %0d returns version %0d, %0d was applied before it",
                       reqs[id].line, mem_value[reqs[id].line], reqs[id].value_at_decision));
    end
    item.due = now + rand_in(rd_lat_min, rd_lat_max);
    item.req = id;
    item.trk = int'(m.trk);
    item.value = mem_value.exists(reqs[id].line) ? mem_value[reqs[id].line] : 0;
    rd_q.push_back(item);
    reqs[id].answered = 1'b1;
    check_wait(id);
  endfunction

  function automatic void mrd_completed(rd_item_t item);
    int id = item.req;
    dlv_item_t d;
    if (!reqs.exists(id)) return;
    reqs[id].delivered = 1'b1;
    if (reqs[id].ready_at >= 0 && !reqs[id].aborted &&
        now - reqs[id].ready_at > long_wait)
      count("held_answer_long");
    if (!reqs[id].aborted) finish_req(id);
    if (reqs[id].aborted || link_down[reqs[id].agent]) return;
    if (reqs[id].range_err) begin
      count("range_read");
      ag_open[reqs[id].agent]--;
      return;
    end
    count("read_data");
    ag_open[reqs[id].agent]--;
    d.due = now + rand_in(1, deliver_lat_max);
    d.req = id;
    d.value = item.value;
    dlv_q[reqs[id].agent].push_back(d);
  endfunction

  function automatic void mwr_taken(ckb_hn_mem_wr_t w);
    int m;
    wr_item_t item;
    if (mwr_exp.size() == 0) begin
      fail("memory write with no write-line applied");
      return;
    end
    m = mwr_exp.pop_front();
    if (msgs[m].range_err && !msgs[m].resolved) begin
      foreach (rel_glob[i]) begin
        if (rel_glob[i] == m) begin
          rel_glob.delete(i);
          break;
        end
      end
      resolve_msg(m, SFR_STALE);
    end
    if (!msgs[m].resolved) fail($sformatf("memory write of message %0d before it is applied", m));
    if (int'(w.entry) != msgs[m].entry || w.laddr != msgs[m].laddr ||
        w.apar != line_apar(msgs[m].laddr) || w.mask != msgs[m].mask)
      fail($sformatf("memory write entry %0d line %0h does not match write-line %0d (entry %0d)",
                     w.entry, w.laddr, m, msgs[m].entry));
    if (w.skip != msgs[m].exp_skip)
      fail($sformatf("memory write of write-line %0d with skip %0d", m, w.skip));
    item.due = now + rand_in(wr_lat_min, wr_lat_max);
    if (item.due <= wr_last_due) item.due = wr_last_due + 1;
    wr_last_due = item.due;
    item.msg = m;
    wr_q.push_back(item);
  endfunction

  function automatic void mwr_completed(int m);
    msgs[m].mem_done = 1'b1;
    msgs[m].done_at = now;
    if (!msgs[m].exp_skip) mem_value[msgs[m].line] = msgs[m].version;
    if (msgs[m].mem_err) begin
      msgs[m].exp_err = 1'b1;
      if (msgs[m].ordered) refused[msgs[m].agent][msgs[m].domain] = 1'b1;
    end
  endfunction

  // ANSWERS
  function automatic void rsp_taken(int a, ckb_hn_rsp_t x);
    if (x.op == OP_GRANT) begin
      int id = -1;
      foreach (reqs[i]) begin
        if (id < 0 && reqs[i].adm_at >= 0 && !reqs[i].answered && !reqs[i].dead &&
            reqs[i].agent == a &&
            reqs[i].txn == int'(x.txn) && reqs[i].kind == KIND_GET_OWN)
          id = i;
      end
      if (id < 0) begin
        fail($sformatf("grant to agent %0d txn %0d, which waits for none", a, x.txn));
        return;
      end
      if (reqs[id].aborted) fail($sformatf("grant of request %0d after its link went down", id));
      if (x.laddr != reqs[id].laddr) fail($sformatf("grant of request %0d, wrong line", id));
      if (x.err != reqs[id].range_err) fail($sformatf("grant of request %0d, err %0d", id, x.err));
      reqs[id].answered = 1'b1;
      reqs[id].delivered = 1'b1;
      check_wait(id);
      if (a == hold_agent && reqs[id].decided_at >= 0 &&
          now - reqs[id].decided_at > long_wait)
        count("held_answer_long");
      ag_open[a]--;
      if (reqs[id].range_err) begin
        count("range_grant");
        finish_req(id);
        return;
      end
      if (reqs[id].decided_at < 0) fail($sformatf("grant of request %0d before its decision", id));
      begin
        int set = set_of(x.laddr);
        int way = dir_find(x.laddr);
        if (way < 0 || !dir_ov[set][way] || dir_o[set][way] != a)
          fail($sformatf("grant of request %0d while the directory does not show the owner", id));
      end
      count("grant");
      begin
        dlv_item_t d;
        d.due = now + rand_in(1, deliver_lat_max);
        d.req = id;
        d.value = 0;
        dlv_q[a].push_back(d);
      end
    end else if (x.op == OP_WR_ACK) begin
      int m;
      if (ack_exp[a].size() == 0) begin
        fail($sformatf("write-ack to agent %0d, which waits for none", a));
        return;
      end
      m = ack_exp[a].pop_front();
      if (int'(x.txn) != msgs[m].txn || x.laddr != msgs[m].laddr ||
          int'(x.domain) != (msgs[m].ordered ? msgs[m].domain : 0) ||
          int'(x.seq) != (msgs[m].ordered ? msgs[m].seq : 0))
        fail($sformatf("write-ack to agent %0d txn %0d out of application order (expected txn %0d)",
                       a, x.txn, msgs[m].txn));
      if (!msgs[m].mem_done) fail($sformatf("write-ack of write-line %0d before memory answered", m));
      if (x.err != msgs[m].exp_err)
        fail($sformatf("write-ack of write-line %0d with err %0d", m, x.err));
      count("wack");
    end else begin
      fail($sformatf("answer with opcode %0d", x.op));
    end
  endfunction

  // WRITE ENTRIES HELD PER AGENT
  // An agent's write-lines admitted and still owed a write-ack are the entries it holds, the
  // admission now on the port, and the write-acks that have left their entries but still wait in
  // the agent's answer queue.
  function automatic void check_wr_count();
    for (int a = 0; a < NA; a++) begin
      int pending;
      int held;
      int owed;
      pending = 0;
      if (adm_rel_valid && adm_rel.kind == KIND_WR_LINE && int'(adm_rel.agent) == a) pending = 1;
      held = int'(wr_count[a]) + pending;
      owed = ack_exp[a].size();
      if (int'(wr_count[a]) > NumWrEnt)
        fail($sformatf("agent %0d holds %0d write entries", a, wr_count[a]));
      if (wr_count_loose[a] && wr_count[a] == '0 && pending == 0 && owed == 0)
        wr_count_loose[a] = 1'b0;
      if (!wr_count_loose[a] && (held > owed || owed - held > ckb_hn_trk_pkg::RspQDepth))
        fail($sformatf("agent %0d holds %0d write entries with %0d write-lines owed a write-ack",
                       a, wr_count[a], owed));
      if (!wr_count_loose[a] && held != owed) count("wr_count_acks_queued");
    end
  endfunction

  // SCRIPTED CASES
  function automatic bit credit_wait(int a);
    if (a != cw_agent || cw_done || link_down[a] || now < cw_from) return 1'b0;
    foreach (cw_drops[i]) begin
      if (now >= cw_drops[i] && now < cw_drops[i] + 3) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The agent gives up a line it owns with a message that stays queued, and asks for it again.
  function automatic void give_up_queued(int a, int line);
    if (ag_state[a][line] != StO) fail($sformatf("agent %0d does not own line %0d yet", a, line));
    send_msg(a, line, 1'b1, 1'b0);
    ag_state[a][line] = StI;
    new_request(a, line, KIND_GET_OWN);
  endfunction

  // Lines 0, 4 and 8 share set 0.
  task automatic script();
    if (now == timeout_at) snp_timeout_cfg <= 8'd24;
    case (test_name)
      "owner_timeout", "owner_drop", "owner_never": begin
        if (now == 10) new_request(1, 0, KIND_GET_OWN);
        if (now == 100) new_request(0, 0, KIND_RD_SHARED);
      end
      "evict_owner_timeout": begin
        if (now == 10) new_request(1, 0, KIND_GET_OWN);
        if (now == 100) new_request(0, 4, KIND_GET_OWN);
      end
      "h5_timeout", "h5_drop", "h5_never": begin
        if (now == 10) new_request(1, 0, KIND_GET_OWN);
        if (now == 60) give_up_queued(1, 0);
        if (now == 100) new_request(0, 0, KIND_RD_SHARED);
      end
      "h5_set_timeout": begin
        if (now == 10) new_request(1, 0, KIND_GET_OWN);
        if (now == 14) new_request(1, 4, KIND_GET_OWN);
        if (now == 60) begin
          give_up_queued(1, 0);
          give_up_queued(1, 4);
        end
        if (now == 100) new_request(0, 8, KIND_GET_OWN);
      end
      default: begin
        if (now == 10) new_request(1, 0, KIND_GET_OWN);
        if (now == 14) new_request(1, 4, KIND_GET_OWN);
        if (now == 100) new_request(0, 8, KIND_GET_OWN);
      end
    endcase
  endtask

  // INPUTS OF THE NEXT CYCLE
  task automatic drive_scheduler();
    int avail;
    int cnt[NA];
    adm_acq_valid_nx = 1'b0;
    adm_rel_valid_nx = 1'b0;
    adm_acq_req = -1;
    adm_rel_msg = -1;
    avail = int'(trk_free) - (adm_acq_valid ? 1 : 0);
    for (int a = 0; a < NA; a++) begin
      cnt[a] = int'(trk_count[a]) + ((adm_acq_valid && int'(adm_acq.agent) == a) ? 1 : 0);
    end
    for (int k = 0; k < NA; k++) begin
      int a = (acq_rr + k) % NA;
      if (link_down[a] || now < up_at[a] + 4 || acq_q[a].size() == 0 || avail <= 0 ||
          cnt[a] >= trk_cap)
        continue;
      begin
        int id = acq_q[a].pop_front();
        ckb_hn_req_t q;
        q = '0;
        q.agent = AgentW'(a);
        q.kind = reqs[id].kind;
        q.txn = TxnW'(reqs[id].txn);
        q.laddr = reqs[id].laddr;
        q.apar = line_apar(reqs[id].laddr);
        q.range_err = reqs[id].range_err;
        adm_acq_valid_nx = 1'b1;
        adm_acq_nx = q;
        reqs[id].adm_at = now;
        reqs[id].isolated = (now - last_adm_at > 6);
        if (last_adm_req >= 0 && reqs.exists(last_adm_req) && now - last_adm_at <= 6)
          reqs[last_adm_req].isolated = 1'b0;
        last_adm_at = now;
        last_adm_req = id;
        trace(id, $sformatf("admitted, agent %0d kind %0d line %0d txn %0d", a, reqs[id].kind,
                            reqs[id].line, reqs[id].txn));
        reqs[id].chained = line_reqs.exists(reqs[id].line) && (line_reqs[reqs[id].line].size() != 0);
        line_reqs[reqs[id].line].push_back(id);
        adm_acq_req = id;
        acq_rr = (a + 1) % NA;
        break;
      end
    end
    for (int k = 0; k < NA; k++) begin
      int a = (rel_rr + k) % NA;
      int m;
      if (k == 0 && chance(rel_hold_pct)) break;
      if (link_down[a] || now < up_at[a] + 4 || rel_q[a].size() == 0 || rel_block[a]) continue;
      if (obey_room && !rel_room) break;
      m = rel_q[a][0];
      if (msgs[m].is_wl && (!wr_free || wl_last)) continue;
      void'(rel_q[a].pop_front());
      begin
        ckb_hn_req_t q;
        q = '0;
        q.agent = AgentW'(a);
        q.kind = msgs[m].is_wl ? KIND_WR_LINE : KIND_RELEASE;
        q.txn = TxnW'(msgs[m].txn);
        q.laddr = msgs[m].laddr;
        q.apar = line_apar(msgs[m].laddr);
        q.mask = msgs[m].mask;
        q.ordered = msgs[m].ordered;
        q.domain = DomW'(msgs[m].domain);
        q.seq = SeqW'(msgs[m].seq);
        q.data_err = msgs[m].data_err;
        q.range_err = msgs[m].range_err;
        adm_rel_valid_nx = 1'b1;
        adm_rel_nx = q;
        adm_rel_entry_nx = msgs[m].is_wl ? wr_free_entry : WrEntW'($urandom);
        msgs[m].adm_at = now;
        if (m == trace_msg)
          $display("TRACE [%0d] message %0d admitted, agent %0d entry %0d", now, m, a,
                   int'(wr_free_entry));
        if (msgs[m].is_wl) begin
          int e = int'(wr_free_entry);
          if (ent_msg[e] >= 0 && msgs.exists(ent_msg[e]) && !msgs[ent_msg[e]].mem_done)
            fail($sformatf("write entry %0d offered while write-line %0d uses it", e, ent_msg[e]));
          ent_msg[e] = m;
          msgs[m].entry = e;
          mwr_exp.push_back(m);
          ack_exp[a].push_back(m);
          if (chance(mem_err_pct)) msgs[m].mem_err = 1'b1;
        end
        rel_glob.push_back(m);
        adm_rel_msg = m;
        rel_rr = (a + 1) % NA;
        break;
      end
    end
    wl_last = (adm_rel_msg >= 0) && msgs[adm_rel_msg].is_wl;
  endtask

  task automatic drive_agents();
    for (int a = 0; a < NA; a++) begin
      srsp_valid_nx[a] = 1'b0;
      if (link_down[a]) continue;
      while (snp_in[a].size() != 0 && snp_in[a][0].due <= now) begin
        agent_snoop(a, snp_in[a].pop_front());
      end
      while (dlv_q[a].size() != 0 && dlv_q[a][0].due <= now) begin
        agent_deliver(a, dlv_q[a].pop_front());
      end
      if (srsp_out[a].size() != 0 && srsp_out[a][0].due <= now) begin
        srsp_item_t o = srsp_out[a].pop_front();
        ckb_hn_srsp_t x;
        x = '0;
        x.agent = AgentW'(a);
        x.pending = o.pending;
        x.tag = TxnW'((o.tag >= 0) ? o.tag : -1 - o.tag);
        x.laddr = o.laddr;
        srsp_valid_nx[a] = 1'b1;
        srsp_nx[a] = x;
        if (o.tag >= 0) begin
          srsp_sent(a, o);
          if (tags_left > 0 && now > 300 && chance(10)) begin
            // the same answer once more: no snoop of that tag is outstanding at the agent
            o.tag = -1 - o.tag;
            o.due = now + 1;
            srsp_out[a].push_front(o);
            tags_left--;
            tag_fault_exp[a]++;
            count("tag_repeat");
          end
        end
      end else if (tags_left > 0 && chance(1) && now > 300) begin
        ckb_hn_srsp_t x;
        x = '0;
        x.agent = AgentW'(a);
        x.tag = chance(50) ? 8'd200 : 8'(NumTrk);
        x.laddr = line_addr(0);
        srsp_valid_nx[a] = 1'b1;
        srsp_nx[a] = x;
        tags_left--;
        tag_fault_exp[a]++;
        count("tag_unknown");
      end
      // Owners write back, sharers drop, new requests
      if (chance(wb_pct)) begin
        int first = rand_in(0, num_lines + private_lines - 1);
        for (int k = 0; k < num_lines + private_lines; k++) begin
          int line = (first + k) % (num_lines + private_lines);
          if (ag_state[a][line] == StO && ag_acq[a][line] < 0) begin
            give_up(a, line);
            break;
          end
        end
      end
      if (chance(drop_pct)) begin
        int line = rand_in(0, num_lines - 1);
        if (ag_state[a][line] == StS) ag_state[a][line] = StI;
      end
      if (num_req_made < num_reqs && ag_open[a] < out_max && chance(req_pct)) new_request(a);
    end
  endtask

  task automatic drive_memory();
    mrd_done_valid_nx = 1'b0;
    mwr_done_valid_nx = 1'b0;
    dat_wait_nx = '0;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].due <= now && reqs.exists(rd_q[i].req) && holding(reqs[rd_q[i].req].agent) &&
          !reqs[rd_q[i].req].aborted) begin
        dat_wait_nx[rd_q[i].trk] = 1'b1;
        if (reqs[rd_q[i].req].ready_at < 0) reqs[rd_q[i].req].ready_at = now;
      end
    end
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].due <= now && !dat_wait_nx[rd_q[i].trk]) begin
        rd_item_t item = rd_q[i];
        rd_q.delete(i);
        mrd_done_valid_nx = 1'b1;
        mrd_done_trk_nx = ReqTrkW'(item.trk);
        mrd_completed(item);
        break;
      end
    end
    if (wr_q.size() != 0 && wr_q[0].due <= now) begin
      wr_item_t item = wr_q.pop_front();
      ckb_hn_mem_wdone_t d;
      d.entry = WrEntW'(msgs[item.msg].entry);
      d.err = msgs[item.msg].mem_err;
      mwr_done_valid_nx = 1'b1;
      mwr_done_nx = d;
      mwr_completed(item.msg);
    end
  endtask

  task automatic drive_filter();
    sf_rsp_valid_nx = 1'b0;
    if (sf_q.size() != 0 && sf_q[0].due <= now) begin
      sf_item_t item = sf_q.pop_front();
      sf_last = item;
      sf_last_at = now;
      sf_rsp_valid_nx = 1'b1;
      sf_rsp_nx = item.rsp;
      sf_deliver(item.rsp);
    end
  endtask

  task automatic drive_links();
    for (int a = 0; a < NA; a++) begin
      if (down_req[a] && !link_down[a]) take_down(a);
      down_req[a] = 1'b0;
      // The table registers down_i and clears the refusals a cycle later, so a write-line
      // applied in the first two cycles of a link-down still sees them.
      if (link_down[a] && now >= down_at[a] + 2) begin
        for (int d = 0; d < NumDom; d++) begin
          if (refused[a][d]) count("refusal_cleared");
          refused[a][d] = 1'b0;
        end
      end
      if (link_down[a] && down_at[a] != now) begin
        if (walk_end[a] == now) walk_finish(a);
        if (now > walk_end[a] && now >= down_at[a] + min_down && drained[a]) begin
          link_down[a] = 1'b0;
          up_at[a] = now;
          foreach (reqs[i]) begin
            if (reqs[i].agent == a && reqs[i].aborted) reqs[i].dead = 1'b1;
          end
          if (now - down_at[a] > drain_max) drain_max = now - down_at[a];
          down_at[a] = -1;
          downs_done++;
        end
      end
    end
    if (down_count > 0 && now == down_next) begin
      int a = (down_agent >= 0) ? down_agent : rand_in(0, NA - 1);
      if (!link_down[a]) begin
        take_down(a);
        down_count--;
      end
      down_next = now + down_gap;
    end
  endtask

  // One cycle: observe the cycle that ended, then drive the next one
  task automatic step();
    // handshakes of the cycle that ended
    if (fault.valid) begin
      fault_seen[fault.code]++;
      case (fault.code)
        HFC_STALE: begin
          if (int'(fault.index) < NA) stale_fault_seen[fault.index]++;
          else fail($sformatf("stale fault names agent %0d", fault.index));
        end
        HFC_SNP_TAG: begin
          if (int'(fault.index) < NA) tag_fault_seen[fault.index]++;
          count("tag_fault");
          if (int'(fault.index) < NA) down_req[fault.index] = 1'b1;
        end
        HFC_SNP_TIMEOUT: begin
          if (int'(fault.index) < NA) tmo_fault_seen[fault.index]++;
          count("timeout_fault");
          if (directed) begin
            if (int'(fault.index) == tmo_agent && !tmo_seen && now >= tmo_lo && now <= tmo_hi) begin
              tmo_seen = 1'b1;
              tmo_at = now;
              count("directed_timeout");
            end else begin
              fail($sformatf("snoop timeout names agent %0d, agent %0d expected from %0d to %0d",
                             fault.index, tmo_agent, tmo_lo, tmo_hi));
            end
          end else if (int'(fault.index) != silent_agent) begin
            bit is_rd;
            if (held_timeout_ok(int'(fault.index), is_rd))
              count(is_rd ? "hold_timeout_read" : "hold_timeout_grant");
            else fail($sformatf("snoop timeout names agent %0d", fault.index));
          end
          if (int'(fault.index) < NA) down_req[fault.index] = 1'b1;
        end
        default: fail($sformatf("fault code %0d", fault.code));
      endcase
    end
    if (stale_event) stale_seen++;
    if (refuse_event) refuse_seen++;
    if (sf_req_valid && sf_req_ready) sf_accept(sf_req);
    if (one_per_cycle_check && !(snp_valid && snp_ready[snp_agent])) begin
      for (int k = 0; k < NumTrk; k++) begin
        if (ctx[k].active && ctx[k].opened_at <= now - 3 &&
            (ctx[k].exp & ~ctx[k].sent & ~ctx[k].downed) != '0) begin
          fail($sformatf("no snoop leaves while tag %0d has snoops to send", k));
          break;
        end
      end
    end
    if (snp_valid && snp_ready[snp_agent]) snp_taken(int'(snp_agent), snp);
    if (early_pct > 0 && snp_valid && !snp_ready[snp_agent] && !link_down[snp_agent] &&
        int'(snp.tag) < NumTrk && ctx[snp.tag].active && !ctx[snp.tag].sent[snp_agent] &&
        !early[snp.tag][snp_agent] && chance(early_pct)) begin
      snp_item_t item;
      item.due = now;
      item.tag = int'(snp.tag);
      item.laddr = snp.laddr;
      early[snp.tag][snp_agent] = 1'b1;
      agent_snoop(int'(snp_agent), item);
      early_hold[snp_agent] = srsp_lat_max + rand_in(4, 12);
      count("early_answer");
    end
    for (int a = 0; a < NA; a++) begin
      if (rsp_valid[a] && rsp_ready[a]) begin
        if (latency_check && rsp[a].op == OP_GRANT) begin
          foreach (reqs[i]) begin
            if (reqs[i].agent == a && reqs[i].txn == int'(rsp[a].txn) && !reqs[i].answered &&
                reqs[i].first_done && reqs[i].isolated) begin
              int lat = now - reqs[i].adm_at;
              if (lat > lat_max) lat_max = lat;
              lat_count++;
              count("latency_measured");
            end
          end
        end
        rsp_taken(a, rsp[a]);
      end
      if (rsp_valid[a] && down[a] && now > down_at[a] + 1)
        fail($sformatf("answer to agent %0d while its link is down", a));
    end
    if (mrd_valid && mrd_ready) mrd_taken(mrd);
    if (mwr_valid && mwr_ready) mwr_taken(mwr);
    begin
      int total = int'(trk_free);
      for (int a = 0; a < NA; a++) total += int'(trk_count[a]);
      if (total != NumReqTrk)
        fail($sformatf("free trackers %0d and held trackers add up to %0d", trk_free, total));
    end
    check_wr_count();
    if (hold_agent >= 0) check_held_late();
    if (directed && !tmo_seen && now == tmo_hi + 1)
      fail($sformatf("no snoop timeout of agent %0d by cycle %0d", tmo_agent, tmo_hi));
    for (int a = 0; a < NA; a++) begin
      grant_sent_nx[a] = rsp_valid[a] && rsp_ready[a] && (rsp[a].op == OP_GRANT);
    end

    // inputs of the next cycle
    now++;
    drive_links();
    drive_filter();
    drive_memory();
    drive_agents();
    if (directed) script();
    drive_scheduler();
    sf_req_ready_nx = chance(sf_ready_pct);
    mrd_ready_nx = chance(mrd_ready_pct);
    mwr_ready_nx = chance(mwr_ready_pct);
    for (int a = 0; a < NA; a++) begin
      snp_ready_nx[a] = chance(snp_ready_pct);
      if (early_hold[a] > 0) begin
        snp_ready_nx[a] = 1'b0;
        early_hold[a]--;
      end
      snp_room_nx[a] = chance(snp_room_pct);
      rsp_ready_nx[a] = !link_down[a] && chance(rsp_ready_pct) && !holding(a);
      if (directed) begin
        rsp_stall_nx[a] = credit_wait(a);
        rsp_wait_nx[a] = credit_wait(a);
      end else begin
        rsp_stall_nx[a] = !link_down[a] && holding(a);
        rsp_wait_nx[a] = !link_down[a] && holding(a) && rsp_valid[a];
      end
      down_nx[a] = link_down[a];
    end
    tick_nx = (tick_period != 0) && ((now % tick_period) == 0);
    adm_acq_valid <= adm_acq_valid_nx;
    adm_acq <= adm_acq_nx;
    adm_rel_valid <= adm_rel_valid_nx;
    adm_rel <= adm_rel_nx;
    adm_rel_entry <= adm_rel_entry_nx;
    srsp_valid <= srsp_valid_nx;
    srsp <= srsp_nx;
    mrd_done_valid <= mrd_done_valid_nx;
    mrd_done_trk <= mrd_done_trk_nx;
    dat_wait <= dat_wait_nx;
    mwr_done_valid <= mwr_done_valid_nx;
    mwr_done <= mwr_done_nx;
    sf_rsp_valid <= sf_rsp_valid_nx;
    sf_rsp <= sf_rsp_nx;
    sf_req_ready <= sf_req_ready_nx;
    mrd_ready <= mrd_ready_nx;
    mwr_ready <= mwr_ready_nx;
    snp_ready <= snp_ready_nx;
    snp_room <= snp_room_nx;
    rsp_ready <= rsp_ready_nx;
    grant_sent <= grant_sent_nx;
    rsp_stall <= rsp_stall_nx;
    rsp_wait <= rsp_wait_nx;
    down <= down_nx;
    tick <= tick_nx;
  endtask

  function automatic bit quiet();
    if (num_req_made < num_reqs) return 1'b0;
    foreach (reqs[i]) begin
      if (reqs[i].adm_at < 0) return 1'b0;
      if (reqs[i].adm_at >= 0 && !reqs[i].answered && !reqs[i].aborted) return 1'b0;
    end
    if (down_count > 0) return 1'b0;
    for (int a = 0; a < NA; a++) begin
      if (rel_q[a].size() != 0 || ack_exp[a].size() != 0 || dlv_q[a].size() != 0) return 1'b0;
      if (srsp_out[a].size() != 0 || snp_in[a].size() != 0 || link_down[a] || down[a])
        return 1'b0;
    end
    if (rel_glob.size() != 0 || sf_q.size() != 0 || rd_q.size() != 0 || wr_q.size() != 0)
      return 1'b0;
    if (int'(trk_free) != NumReqTrk || !wr_free) return 1'b0;
    return 1'b1;
  endfunction

  // CYCLE WATCHDOG
  int watchdog;

  // MAIN
  initial begin
    settings();
    for (int k = 0; k < seed_offset; k++) void'($urandom);
    errors = 0;
    now = 0;
    rst_n = 1'b0;
    adm_acq_valid = 1'b0;
    adm_acq = '0;
    adm_rel_valid = 1'b0;
    adm_rel = '0;
    adm_rel_entry = '0;
    sf_req_ready = 1'b0;
    sf_rsp_valid = 1'b0;
    sf_rsp = '0;
    snp_ready = '0;
    snp_room = '0;
    srsp_valid = '0;
    srsp = '0;
    rsp_ready = '0;
    grant_sent = '0;
    rsp_stall = '0;
    rsp_wait = '0;
    mrd_ready = 1'b0;
    mrd_done_valid = 1'b0;
    mrd_done_trk = '0;
    dat_wait = '0;
    mwr_ready = 1'b0;
    mwr_done_valid = 1'b0;
    mwr_done = '0;
    down = '0;
    tick = 1'b0;
    adm_acq_nx = '0;
    adm_rel_nx = '0;
    adm_rel_entry_nx = '0;
    srsp_nx = '0;
    mrd_done_trk_nx = '0;
    dat_wait_nx = '0;
    mwr_done_nx = '0;
    sf_rsp_nx = '0;
    down_nx = '0;
    snp_timeout_cfg = 8'(snp_timeout);
    tags_left = tag_count;
    version_next = 0;
    victim_rr = 0;
    down_next = down_first;
    wl_last = 1'b0;
    wr_last_due = 0;
    lat_max = 0;
    drain_max = 0;
    for (int t = 0; t < NumReqTrk; t++) trk_req[t] = -1;
    for (int e = 0; e < NumEvTrk; e++) tag_ev[e] = -1;
    for (int e = 0; e < NumWrEnt; e++) ent_msg[e] = -1;
    sf_last_at = -1;
    for (int a = 0; a < NA; a++) begin
      down_at[a] = -1;
      walk_end[a] = -1;
      link_down[a] = 1'b0;
      down_req[a] = 1'b0;
      up_at[a] = -100;
      ag_txn[a] = 16 * a;
      for (int line = 0; line < MaxLines; line++) begin
        ag_state[a][line] = StI;
        ag_acq[a][line] = -1;
      end
    end
    for (int line = 0; line < MaxLines; line++) begin
      last_value[line] = 0;
      mem_value[line] = 0;
    end
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) dir_v[s][w] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    watchdog = 400 * num_reqs + 20000;
    forever begin
      @(posedge clk);
      step();
      if (quiet()) break;
      if (now > watchdog) begin
        fail($sformatf("cycle watchdog: %0d of %0d requests made", num_req_made, num_reqs));
        break;
      end
    end
    adm_acq_valid <= 1'b0;
    adm_rel_valid <= 1'b0;
    sf_rsp_valid <= 1'b0;
    srsp_valid <= '0;
    mrd_done_valid <= 1'b0;
    mwr_done_valid <= 1'b0;
    repeat (10) @(posedge clk);
    finish_checks();
    $finish;
  end

  task automatic finish_checks();
    int stale_total = 0;
    int stale_fault_total = 0;
    foreach (reqs[i]) begin
      if (reqs[i].adm_at >= 0 && !reqs[i].answered && !reqs[i].aborted)
        fail($sformatf("request %0d of agent %0d never answered", i, reqs[i].agent));
    end
    for (int a = 0; a < NA; a++) begin
      stale_total += stale_exp[a];
      stale_fault_total += stale_fault_seen[a];
      if (int'(trk_count[a]) != 0) fail($sformatf("agent %0d still holds trackers", a));
      if (wr_count[a] != '0) fail($sformatf("agent %0d still holds write entries", a));
      if (!drained[a]) fail($sformatf("agent %0d not drained", a));
      // two bad tags of one agent before its link goes down may give one report
      if ((tag_fault_exp[a] != 0 && tag_fault_seen[a] == 0) || tag_fault_seen[a] > tag_fault_exp[a])
        fail($sformatf("agent %0d sent %0d bad tags, %0d faults", a, tag_fault_exp[a],
                       tag_fault_seen[a]));
      for (int line = 0; line < num_lines; line++) begin
        if (ag_state[a][line] != StI) check_copy(a, line, ag_state[a][line]);
      end
    end
    if (stale_seen != stale_total)
      fail($sformatf("%0d stale events for %0d stale messages", stale_seen, stale_total));
    if (stale_fault_total != stale_total)
      fail($sformatf("%0d stale faults for %0d stale messages", stale_fault_total, stale_total));
    if (refuse_seen != refuse_exp)
      fail($sformatf("%0d refusal events for %0d refused write-lines", refuse_seen, refuse_exp));
    if (int'(trk_free) != NumReqTrk) fail("request trackers still busy at the end");
    for (int t = 0; t < NumReqTrk; t++) begin
      if (way_hold[t].valid) fail($sformatf("tracker %0d still holds a way", t));
    end
    for (int line = 0; line < num_lines; line++) begin
      if (mem_value[line] != last_value[line])
        fail($sformatf("line %0d holds version %0d in memory, %0d applied last", line,
                       mem_value[line], last_value[line]));
    end
    foreach (cover_need[name]) begin
      int seen = cov.exists(name) ? cov[name] : 0;
      if (seen < cover_need[name])
        fail($sformatf("case %s reached %0d times, %0d needed", name, seen, cover_need[name]));
    end
    if (latency_check) begin
      $display("hn_trk %s: no-snoop get-ownership, admission to grant taken %0d cycles at most",
               test_name, lat_max);
      if (lat_max > 6) fail($sformatf("grant %0d cycles after admission, 6 allowed", lat_max));
    end
    if (drain_max != 0)
      $display("hn_trk %s: link-down to drained and walked at most %0d cycles", test_name,
               drain_max);
    if (directed && tmo_seen)
      $display("hn_trk %s: snoop timeout of agent %0d at cycle %0d, expected from %0d to %0d",
               test_name, tmo_agent, tmo_at, tmo_lo, tmo_hi);
    $display("hn_trk %s: requests %0d, messages %0d, evictions %0d, link-downs %0d", test_name,
             num_req_made, num_msg_made, num_ev_made, downs_done);
    foreach (cov[name]) $display("hn_trk %s: case %s %0d", test_name, name, cov[name]);
    if (errors == 0) $display("hn_trk %s: 1 passed, 0 failed", test_name);
    else $display("hn_trk %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    if (errors != 0) $error("hn_trk %s failed", test_name);
  endtask

endmodule
