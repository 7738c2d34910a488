// Unit testbench of the snoop filter against a directory model and a tracker-like driver.
`timescale 1ns / 1ps

module tb_hn_sf #(
    parameter int unsigned NumAgents = 4
);
  import ckb_pkg::*;
  import ckb_hn_pkg::*;

  localparam int unsigned WalkBound = NumSets * WalkMinGap + 32;
  localparam int unsigned InitBound = NumSets + 16;
  localparam int unsigned FaultBound = 16;
  localparam int unsigned EntryBits = 1 + TagW + NumAgents + 1 + AgentW;
  localparam int unsigned RowBits = NumWays * (EntryBits + (EntryBits + 7) / 8);  // with parity

  // SOURCES OF OPERATIONS
  localparam int SrcDirect = 0;
  localparam int SrcTrk = 1;  // request tracker's own operation
  localparam int SrcEvict = 2;  // eviction tracker's SF_EVICT or its SF_FINAL hand-over
  localparam int SrcOwnerRel = 3;  // owner's release-class message a tracker waits for
  localparam int SrcFill = 4;  // release-class message of an agent, not waited on

  // TRACKER STATES
  localparam int TIdle = 0;
  localparam int TAcq = 1;  // SF_ACQ queued or in flight
  localparam int TRetry = 2;  // SFR_FULL, SF_ACQ again at due
  localparam int TOwnRel = 3;  // SFR_WAIT, own release-class message queued or in flight
  localparam int TSnoop = 4;  // snoops out, owner's message or SF_FINAL to come
  localparam int TFinal = 5;  // SF_FINAL queued or in flight
  localparam int THold = 6;  // holds its way until due
  localparam int TEvWait = 7;  // victim chosen, waits for an eviction tracker and the victim line
  localparam int TEvict = 8;  // eviction in progress

  // TEST SETTINGS
  string test_name;
  int run_cycles;  // random traffic runs this long
  int start_pct;  // chance per cycle that an idle tracker starts
  int fill_pct;  // chance per idle cycle of an agent's release-class message
  int pending_pct;  // a snooped owner answers PENDING
  int hold_max;  // cycles a tracker keeps its way after its answer
  int snoop_max;  // cycles from SFR_SNOOP to the answers
  int num_pool_sets;
  int tags_per_set;
  int pool_sets[$];
  int walk_agents;  // agents that may be down at one time, 0 for none
  int down_gap_max;
  int inject_every;  // cycles between parity injections, 0 for none
  int reset_at;  // cycle of a reset in mid-traffic, 0 for none
  bit full_load;
  bit sweep_all;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic req_valid;
  ckb_hn_sf_req_t req;
  logic req_ready;
  logic rsp_valid;
  ckb_hn_sf_rsp_t rsp;
  ckb_hn_way_hold_t [NumReqTrk-1:0] way_hold;
  logic [NumAgents-1:0] down;
  logic [NumAgents-1:0] down_want;  // applied at the next falling edge
  logic [NumAgents-1:0] walk_done;
  logic init_done;
  ckb_hn_fault_t fault;
  ckb_hn_inj_t inj;
  logic inj_fire;
  logic evict_event;

  ckb_hn_sf #(
      .NumAgents(NumAgents)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_i        (req),
      .req_ready_o  (req_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .way_hold_i   (way_hold),
      .down_i       (down),
      .walk_done_o  (walk_done),
      .init_done_o  (init_done),
      .fault_o      (fault),
      .inj_i        (inj),
      .inj_fire_o   (inj_fire),
      .evict_event_o(evict_event)
  );

  // CLOCK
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

  // DIRECTORY MODEL
  typedef struct packed {
    logic valid;
    logic [TagW-1:0] tag;
    logic [NumAgents-1:0] pres;
    logic ov;
    logic [AgentW-1:0] own;
  } ment_t;

  typedef ment_t [NumWays-1:0] row_t;

  row_t mdl[NumSets];

  function automatic logic [SetW-1:0] set_of(logic [LineAddrW-1:0] laddr);
    return laddr[SetW-1:0];
  endfunction

  function automatic logic [TagW-1:0] tag_of(logic [LineAddrW-1:0] laddr);
    return laddr[LineAddrW-1:SetW];
  endfunction

  function automatic logic [NumAgents-1:0] abit(logic [AgentW-1:0] agent);
    return NumAgents'(1) << agent;
  endfunction

  function automatic bit has(logic [NumAgents-1:0] mask, logic [AgentW-1:0] agent);
    return ((mask >> agent) & NumAgents'(1)) != '0;
  endfunction

  function automatic logic [NumAgents-1:0] vis_pres(ment_t e, logic [NumAgents-1:0] mask);
    return e.valid ? (e.pres & ~mask) : '0;
  endfunction

  function automatic logic vis_ov(ment_t e, logic [NumAgents-1:0] mask);
    return e.valid && e.ov && !has(mask, e.own);
  endfunction

  function automatic bit no_holder(ment_t e, logic [NumAgents-1:0] mask);
    return (vis_pres(e, mask) == '0) && !vis_ov(e, mask);
  endfunction

  // A valid way with no holder left, not held, may already be gone in the filter (walk or free
  // rule), so a lookup may miss it.
  function automatic bit ghost(ment_t e, logic [NumAgents-1:0] mask, logic busy);
    return e.valid && no_holder(e, mask) && !busy;
  endfunction

  // TRANSACTION-TABLE VIEW
  ckb_hn_way_hold_t hold_tbl[NumReqTrk];

  function automatic logic [NumWays-1:0] busy_of(logic [SetW-1:0] set, int excl);
    logic [NumWays-1:0] b;
    b = '0;
    for (int t = 0; t < NumReqTrk; t++) begin
      if (hold_tbl[t].valid && (hold_tbl[t].set == set) && (t != excl)) b[hold_tbl[t].way] = 1'b1;
    end
    return b;
  endfunction

  // OPERATIONS
  typedef struct {
    ckb_hn_sf_req_t req;
    int src;
    int tid;
    int id;
    int masks_seen;
    logic [NumAgents-1:0] masks[4];
  } op_t;

  op_t inflight[$];
  op_t pend_rel[$];
  op_t pend_fe[$];
  op_t pend_acq[$];
  op_t pend_dir[$];
  op_t offer;
  int offer_from;  // 0 none, 1 rel, 2 final/evict, 3 acq, 4 directed, 5 filler
  int next_id;
  ckb_hn_sf_rsp_t dir_rsp[int];

  function automatic ckb_hn_sf_req_t make_req(ckb_hn_sf_op_e op, ckb_hn_kind_e kind, int trk,
                                              int agent, logic [LineAddrW-1:0] laddr);
    ckb_hn_sf_req_t r;
    r = '0;
    r.op = op;
    r.kind = kind;
    r.trk = HnTrkW'(trk);
    r.agent = AgentW'(agent);
    r.laddr = laddr;
    return r;
  endfunction

  function automatic op_t make_op(ckb_hn_sf_req_t r, int src, int tid);
    op_t o;
    o.req = r;
    o.src = src;
    o.tid = tid;
    o.id = next_id++;
    o.masks_seen = 0;
    return o;
  endfunction

  // STATISTICS
  int res_count[8];
  int op_count[4];
  int held_cycles;
  int same_set_takes;
  int same_bank_takes;
  int hn1_count;  // release-class message applied on a way held for an eviction
  int freed_count;
  int orphan_reuse;
  int ghost_misses;
  int view_alt;
  int par_err_seen;
  int inj_fired;
  int faults_seen;
  int evict_events;
  int walks_done;
  int walk_max;
  int walk_min;
  int results_seen;
  logic [SetW-1:0] recent_set[4];
  int recent_valid;

  // PREDICTION
  // Checks one result against the model under one view (down mask, busy ways) and gives the row
  // after it. Free choices (allocated way, victim) are taken from the result once checked legal.
  function automatic bit predict(input op_t o, input row_t row_in, input logic [NumAgents-1:0] mask,
                                 input logic [NumWays-1:0] busy_all,
                                 input logic [NumWays-1:0] busy_fin, input ckb_hn_sf_rsp_t r,
                                 output row_t row_out, output string why);
    row_t row;
    ckb_hn_sf_req_t q;
    logic [TagW-1:0] tag;
    logic [SetW-1:0] set;
    logic [NumAgents-1:0] me;
    logic [NumAgents-1:0] ret;
    logic [NumAgents-1:0] snp;
    logic [NumAgents-1:0] exp_pres;
    logic exp_ov;
    logic [AgentW-1:0] exp_own;
    ckb_hn_sf_res_e exp_res;
    bit rec;
    bit exp_hit;
    bit exp_way_valid;
    bit exp_freed;
    bit chk_victim;
    int h;
    int w;
    ment_t e;
    ment_t n;

    q = o.req;
    row = row_in;
    row_out = row_in;
    why = "";
    tag = tag_of(q.laddr);
    set = set_of(q.laddr);
    me = abit(q.agent);
    rec = (q.kind != KIND_RD_ONCE) && !has(mask, q.agent);
    ret = q.returned[NumAgents-1:0];
    exp_pres = '0;
    exp_ov = 1'b0;
    exp_own = '0;
    exp_hit = 1'b0;
    exp_way_valid = 1'b0;
    exp_freed = 1'b0;
    chk_victim = 1'b0;
    exp_res = SFR_DONE;

    if ((q.op == SF_ACQ) || (q.op == SF_REL)) begin
      h = -1;
      for (int k = 0; k < NumWays; k++) begin
        if (row[k].valid && (row[k].tag == tag)) h = k;
      end
      if ((h >= 0) && !r.hit && ghost(row[h], mask, busy_all[h])) begin
        row[h].valid = 1'b0;
        h = -1;
      end
      exp_hit = (h >= 0);
      if (r.hit != exp_hit) begin
        why = $sformatf("hit %0d, model %0d", r.hit, exp_hit);
        return 0;
      end
      if (exp_hit) begin
        e = row[h];
        exp_pres = vis_pres(e, mask);
        exp_ov = vis_ov(e, mask);
        exp_own = e.own;
        if (r.way != WayW'(h)) begin
          why = $sformatf("hit way %0d, model %0d", r.way, h);
          return 0;
        end
      end
    end

    case (q.op)
      SF_ACQ: begin
        if (exp_hit) begin
          snp = '0;
          if (exp_ov && (exp_own != q.agent)) snp = abit(exp_own);
          if ((q.kind == KIND_GET_OWN) || (q.kind == KIND_RD_UNIQUE)) snp |= exp_pres & ~me;
          if ((q.kind != KIND_RD_ONCE) && exp_ov && (exp_own == q.agent)) begin
            exp_res = SFR_WAIT;
            exp_way_valid = 1'b1;
          end else if (snp != '0) begin
            exp_res = SFR_SNOOP;
            exp_way_valid = 1'b1;
          end else begin
            exp_res = SFR_DONE;
            exp_way_valid = 1'b1;
            n = row[h];
            case (q.kind)
              KIND_RD_SHARED: begin
                n.pres = exp_pres | (rec ? me : '0);
                n.ov   = 1'b0;
              end
              KIND_GET_OWN, KIND_RD_UNIQUE: begin
                n.pres = '0;
                n.ov   = rec;
                n.own  = q.agent;
              end
              default: ;
            endcase
            row[h] = n;
          end
        end else if (!rec) begin
          exp_res = SFR_DONE;
        end else begin
          logic [NumWays-1:0] free;
          logic [NumWays-1:0] idle;
          for (int k = 0; k < NumWays; k++) begin
            free[k] = !row[k].valid || ghost(row[k], mask, busy_all[k]);
            idle[k] = row[k].valid && !busy_all[k];
          end
          w = int'(r.way);
          if (free != '0) begin
            exp_res = SFR_DONE;
            exp_way_valid = 1'b1;
            if ((r.res == SFR_DONE) && r.way_valid && !free[w]) begin
              why = $sformatf("allocated way %0d is not free (free %b)", w, free);
              return 0;
            end
            if ((r.res == SFR_DONE) && r.way_valid) begin
              n = '0;
              n.valid = 1'b1;
              n.tag = tag;
              if (q.kind == KIND_RD_SHARED) n.pres = me;
              else begin
                n.ov  = 1'b1;
                n.own = q.agent;
              end
              row[w] = n;
            end
          end else if (idle != '0) begin
            exp_res = SFR_VICTIM;
            exp_way_valid = 1'b1;
            chk_victim = 1'b1;
            if ((r.res == SFR_VICTIM) && !idle[w]) begin
              why = $sformatf("victim way %0d is not idle (idle %b)", w, idle);
              return 0;
            end
            if (r.res == SFR_VICTIM) begin
              exp_pres = vis_pres(row[w], mask);
              exp_ov   = vis_ov(row[w], mask);
              exp_own  = row[w].own;
            end
          end else begin
            exp_res = SFR_FULL;
          end
        end
      end

      SF_REL: begin
        exp_res = SFR_STALE;
        if (exp_hit && exp_ov && (exp_own == q.agent)) begin
          exp_res = SFR_APPLIED;
          n = row[h];
          n.ov = 1'b0;
          n.pres = exp_pres;
          if ((exp_pres == '0) && !busy_all[h]) begin
            n.valid   = 1'b0;
            exp_freed = 1'b1;
          end
          row[h] = n;
        end
      end

      SF_FINAL: begin
        exp_res = SFR_DONE;
        if (q.way_valid) begin
          w = int'(q.way);
          e = row[w];
          exp_pres = vis_pres(e, mask);
          exp_ov = vis_ov(e, mask);
          exp_own = e.own;
          n = e;
          if (e.valid && (e.tag == tag)) begin
            n.pres = exp_pres & ~ret;
            n.ov   = exp_ov && !has(ret, e.own);
          end else begin
            n = '0;
            n.valid = 1'b1;
            n.tag = tag;
          end
          case (q.kind)
            KIND_RD_SHARED: begin
              n.pres = n.pres | (rec ? me : '0);
              n.ov   = 1'b0;
            end
            KIND_GET_OWN, KIND_RD_UNIQUE: begin
              n.pres = '0;
              n.ov   = rec;
              n.own  = q.agent;
            end
            default: ;
          endcase
          if ((n.pres == '0) && !n.ov && !busy_fin[w]) begin
            n.valid   = 1'b0;
            exp_freed = 1'b1;
          end
          row[w] = n;
        end
      end

      SF_EVICT: begin
        w = int'(q.way);
        e = row[w];
        if (!r.hit && ghost(e, mask, busy_all[w])) begin
          row[w].valid = 1'b0;
          e = row[w];
        end
        exp_hit = e.valid;
        exp_pres = vis_pres(e, mask);
        exp_ov = vis_ov(e, mask);
        exp_own = e.own;
        chk_victim = e.valid;
        if (r.hit != exp_hit) begin
          why = $sformatf("evict way valid %0d, model %0d", r.hit, exp_hit);
          return 0;
        end
      end
      default: ;
    endcase

    if (r.res != exp_res) begin
      why = $sformatf("result %s, model %s", r.res.name(), exp_res.name());
      return 0;
    end
    if (r.way_valid != exp_way_valid) begin
      why = $sformatf("way_valid %0d, model %0d", r.way_valid, exp_way_valid);
      return 0;
    end
    if (r.sharers != MaxAgents'(exp_pres)) begin
      why = $sformatf("sharers %b, model %b", r.sharers, exp_pres);
      return 0;
    end
    if ((r.owner_valid != exp_ov) || (exp_ov && (r.owner != exp_own))) begin
      why = $sformatf("owner %0d/%0d, model %0d/%0d", r.owner_valid, r.owner, exp_ov, exp_own);
      return 0;
    end
    if (chk_victim && (r.victim_laddr != {row[int'(r.way)].tag, set})) begin
      why = $sformatf("victim line %h, model %h", r.victim_laddr, {row[int'(r.way)].tag, set});
      return 0;
    end
    if (r.freed != exp_freed) begin
      why = $sformatf("freed %0d, model %0d", r.freed, exp_freed);
      return 0;
    end
    row_out = row;
    return 1;
  endfunction

  // RESULT CHECK
  logic [NumAgents-1:0] walking;

  // The filter sees the link state applied at the falling edge, and an agent stays down until its
  // walk is over.
  function automatic logic [NumAgents-1:0] mask_now();
    return down;
  endfunction

  bit trace_on;

  task automatic check_result(input ckb_hn_sf_rsp_t r, output op_t o, output bit ok_out);
    row_t row_new;
    row_t best;
    string why;
    string first_why;
    logic [SetW-1:0] set;
    logic [NumWays-1:0] busy_all;
    logic [NumWays-1:0] busy_fin;
    bit ok;
    ok_out = 1'b0;
    if (inflight.size() == 0) begin
      fail("result with no operation in flight");
      o.src = -1;
      return;
    end
    o = inflight.pop_front();
    results_seen++;
    if (trace_on) begin
      $display("[%0d] %s a%0d %s trk %0d line %h way %0d/%0d:", now, o.req.op.name(), o.req.agent,
               o.req.kind.name(), o.req.trk, o.req.laddr, o.req.way_valid, o.req.way,
               " %s hit %0d way %0d/%0d sh %b own %0d/%0d vic %h freed %0d mask %b", r.res.name(),
               r.hit, r.way_valid, r.way, r.sharers[NumAgents-1:0], r.owner_valid, r.owner,
               r.victim_laddr, r.freed, mask_now());
    end
    if ((r.op != o.req.op) || (r.trk != o.req.trk) || (r.agent != o.req.agent) ||
        (r.laddr != o.req.laddr)) begin
      fail($sformatf(
           "result out of order: %s trk %0d line %h, expected %s trk %0d line %h",
           r.op.name(),
           r.trk,
           r.laddr,
           o.req.op.name(),
           o.req.trk,
           o.req.laddr
           ));
      return;
    end
    op_count[o.req.op]++;
    set = set_of(o.req.laddr);
    if (r.par_err) begin
      par_err_seen++;
      if (par_err_seen > inj_fired) fail("parity error without an injection");
      if (r.way_valid || r.freed) fail("a result with a parity error holds or frees a way");
      ok_out = 1'b1;
      return;
    end
    busy_all = busy_of(set, -1);
    busy_fin = busy_of(set, (int'(o.req.trk) < NumReqTrk) ? int'(o.req.trk) : -1);
    ok = 1'b0;
    first_why = "";
    for (int v = o.masks_seen; v >= 0; v--) begin
      logic [NumAgents-1:0] m;
      m = (v == o.masks_seen) ? mask_now() : o.masks[v];
      if (!ok) begin
        if (predict(o, mdl[set], m, busy_all, busy_fin, r, row_new, why)) begin
          ok   = 1'b1;
          best = row_new;
          if (v != o.masks_seen) view_alt++;
        end else if (first_why == "") begin
          first_why = why;
        end
      end
    end
    if (!ok) begin
      fail($sformatf(
           "%s agent %0d kind %s trk %0d line %h way %0d: %s",
           o.req.op.name(),
           o.req.agent,
           o.req.kind.name(),
           o.req.trk,
           o.req.laddr,
           o.req.way,
           first_why
           ));
      return;
    end
    for (int k = 0; k < NumWays; k++) begin
      if (mdl[set][k].valid && !best[k].valid && !r.freed && (o.req.op != SF_FINAL)) ghost_misses++;
    end
    mdl[set] = best;
    res_count[r.res]++;
    if (r.freed) freed_count++;
    ok_out = 1'b1;
  endtask

  // TRACKERS
  typedef struct {
    int st;
    int agent;
    ckb_hn_kind_e kind;
    logic [LineAddrW-1:0] laddr;
    logic [WayW-1:0] way;
    bit has_way;
    logic [NumAgents-1:0] returned;
    bit owner_wait;
    int owner;
    int due;
    int ev;
    logic [LineAddrW-1:0] vline;
  } trk_t;

  trk_t trk[NumReqTrk];
  int ev_user[NumEvTrk];  // request tracker served by each eviction tracker, or -1
  int line_user[logic [LineAddrW-1:0]];  // tracker of each active line
  bit drive_on;
  bit start_on;

  function automatic bit set_in_flight(logic [SetW-1:0] set);
    foreach (inflight[i]) begin
      if (set_of(inflight[i].req.laddr) == set) return 1;
    end
    return 0;
  endfunction

  function automatic bit agent_up(int a);
    return !down[a] && !down_want[a] && !walking[a];
  endfunction

  function automatic logic [LineAddrW-1:0] pick_line();
    int s;
    s = pool_sets[$urandom_range(pool_sets.size()-1)];
    return {TagW'($urandom_range(tags_per_set - 1) * 7 + 3), SetW'(s)};
  endfunction

  function automatic ckb_hn_kind_e pick_kind();
    case ($urandom_range(
        9
    ))
      0, 1: return KIND_RD_ONCE;
      2, 3, 4: return KIND_RD_SHARED;
      5, 6: return KIND_GET_OWN;
      default: return KIND_RD_UNIQUE;
    endcase
  endfunction

  task automatic hold_way(int t, logic [SetW-1:0] set, logic [WayW-1:0] way);
    hold_tbl[t].valid = 1'b1;
    hold_tbl[t].set = set;
    hold_tbl[t].way = way;
    trk[t].way = way;
    trk[t].has_way = 1'b1;
  endtask

  function automatic bit can_end(int t);
    return !trk[t].has_way || !set_in_flight(hold_tbl[t].set);
  endfunction

  task automatic end_trk(int t);
    hold_tbl[t].valid = 1'b0;
    trk[t].has_way = 1'b0;
    trk[t].st = TIdle;
    line_user.delete(trk[t].laddr);
  endtask

  task automatic queue_acq(int t);
    ckb_hn_sf_req_t r;
    r = make_req(SF_ACQ, trk[t].kind, t, trk[t].agent, trk[t].laddr);
    pend_acq.push_back(make_op(r, SrcTrk, t));
    trk[t].st = TAcq;
  endtask

  task automatic queue_final(int t, int src);
    ckb_hn_sf_req_t r;
    r = make_req(SF_FINAL, trk[t].kind, t, trk[t].agent, trk[t].laddr);
    r.way = trk[t].way;
    r.way_valid = 1'b1;
    r.returned = MaxAgents'(trk[t].returned);
    pend_fe.push_back(make_op(r, src, t));
    trk[t].st = (src == SrcEvict) ? TEvict : TFinal;
  endtask

  task automatic queue_owner_rel(int t, int agent, logic [LineAddrW-1:0] laddr);
    ckb_hn_sf_req_t r;
    r = make_req(SF_REL, chance(50) ? KIND_WR_LINE : KIND_RELEASE, 0, agent, laddr);
    pend_rel.push_back(make_op(r, SrcOwnerRel, t));
  endtask

  // A snooped agent that is down counts as RETURNED. The owner answers PENDING at times and then
  // sends its release-class message.
  task automatic answer_snoops(int t, logic [NumAgents-1:0] holders, bit ov, int owner,
                               logic [LineAddrW-1:0] laddr);
    trk[t].returned   = '0;
    trk[t].owner_wait = 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      if (holders[a] && (!agent_up(a) || chance(60))) trk[t].returned[a] = 1'b1;
    end
    if (ov) begin
      if (agent_up(owner) && chance(pending_pct)) begin
        trk[t].owner_wait = 1'b1;
        trk[t].owner = owner;
        queue_owner_rel(t, owner, laddr);
      end else begin
        trk[t].returned[owner] = 1'b1;
      end
    end
  endtask

  task automatic on_trk_result(op_t o, ckb_hn_sf_rsp_t r);
    int t;
    logic [NumAgents-1:0] snooped;
    t = o.tid;
    if (r.par_err) begin
      // redo the operation, as a table would after the fatal report is handled
      case (o.req.op)
        SF_ACQ:  pend_acq.push_back(make_op(o.req, o.src, t));
        SF_REL:  pend_rel.push_back(make_op(o.req, o.src, t));
        default: pend_fe.push_back(make_op(o.req, o.src, t));
      endcase
      return;
    end
    case (o.src)
      SrcTrk: begin
        if (o.req.op == SF_ACQ) begin
          case (r.res)
            SFR_DONE: begin
              if (r.way_valid) begin
                hold_way(t, set_of(o.req.laddr), r.way);
                trk[t].st  = THold;
                trk[t].due = now + $urandom_range(1, hold_max);
              end else begin
                end_trk(t);
              end
            end
            SFR_SNOOP: begin
              hold_way(t, set_of(o.req.laddr), r.way);
              snooped = '0;
              if ((o.req.kind == KIND_GET_OWN) || (o.req.kind == KIND_RD_UNIQUE)) begin
                snooped = r.sharers[NumAgents-1:0] & ~abit(o.req.agent);
              end
              answer_snoops(t, snooped, r.owner_valid && (int'(r.owner) != int'(o.req.agent)),
                            int'(r.owner), o.req.laddr);
              trk[t].st  = TSnoop;
              trk[t].due = now + $urandom_range(1, snoop_max);
            end
            SFR_WAIT: begin
              hold_way(t, set_of(o.req.laddr), r.way);
              trk[t].st = TOwnRel;
              queue_owner_rel(t, int'(o.req.agent), o.req.laddr);
            end
            SFR_VICTIM: begin
              hold_way(t, set_of(o.req.laddr), r.way);
              trk[t].vline = r.victim_laddr;
              trk[t].st = TEvWait;
              trk[t].returned = '0;
              trk[t].owner_wait = 1'b0;
            end
            SFR_FULL: begin
              trk[t].st  = TRetry;
              trk[t].due = now + $urandom_range(4, 40);
            end
            default: fail($sformatf("tracker %0d: result %s for SF_ACQ", t, r.res.name()));
          endcase
        end else begin
          // SF_FINAL of its own snoops
          trk[t].st  = THold;
          trk[t].due = now + $urandom_range(0, 4);
        end
      end
      SrcEvict: begin
        if (o.req.op == SF_EVICT) begin
          answer_snoops(t, r.sharers[NumAgents-1:0], r.owner_valid, int'(r.owner), trk[t].vline);
          trk[t].due = now + $urandom_range(1, snoop_max);
        end else begin
          ev_user[trk[t].ev] = -1;
          line_user.delete(trk[t].vline);
          trk[t].st  = THold;
          trk[t].due = now + $urandom_range(1, hold_max);
        end
      end
      SrcOwnerRel: begin
        if (trk[t].st == TOwnRel) begin
          queue_acq(t);
        end else begin
          if (r.res == SFR_APPLIED) begin
            if (hold_tbl[t].valid && (hold_tbl[t].set == set_of(
                    o.req.laddr
                )) && (trk[t].st == TEvWait || trk[t].st == TEvict))
              hn1_count++;
          end
          trk[t].owner_wait = 1'b0;
        end
      end
      default: ;
    endcase
  endtask

  // One step of every tracker, in the cycle's order
  task automatic drive_trackers();
    for (int t = 0; t < NumReqTrk; t++) begin
      case (trk[t].st)
        TIdle: begin
          if (start_on && chance(start_pct)) begin
            logic [LineAddrW-1:0] l;
            int a;
            a = $urandom_range(NumAgents - 1);
            l = pick_line();
            if (agent_up(a) && !line_user.exists(l)) begin
              trk[t].agent = a;
              trk[t].kind = pick_kind();
              trk[t].laddr = l;
              trk[t].has_way = 1'b0;
              line_user[l] = t;
              queue_acq(t);
            end
          end
        end
        TRetry:  if (int'(now) >= trk[t].due) queue_acq(t);
        TSnoop: begin
          if ((int'(now) >= trk[t].due) && !trk[t].owner_wait) queue_final(t, SrcTrk);
        end
        THold: begin
          if ((int'(now) >= trk[t].due) && can_end(t)) end_trk(t);
        end
        TEvWait: begin
          int e;
          e = -1;
          for (int k = 0; k < NumEvTrk; k++) if ((e < 0) && (ev_user[k] < 0)) e = k;
          if ((e >= 0) && !line_user.exists(trk[t].vline)) begin
            ckb_hn_sf_req_t r;
            ev_user[e] = t;
            trk[t].ev = e;
            line_user[trk[t].vline] = t;
            r = make_req(SF_EVICT, trk[t].kind, NumReqTrk + e, trk[t].agent, trk[t].vline);
            r.way = trk[t].way;
            pend_fe.push_back(make_op(r, SrcEvict, t));
            trk[t].st  = TEvict;
            trk[t].due = now + 1000000;
          end
        end
        TEvict: begin
          if ((int'(now) >= trk[t].due) && !trk[t].owner_wait) begin
            queue_final(t, SrcEvict);
            trk[t].due = now + 1000000;
          end
        end
        default: ;
      endcase
    end
  endtask

  function automatic bit trackers_idle();
    for (int t = 0; t < NumReqTrk; t++) if (trk[t].st != TIdle) return 0;
    return 1;
  endfunction

  // An agent's release-class message on a pool line, from its owner at times
  function automatic op_t fill_op();
    logic [LineAddrW-1:0] l;
    int a;
    ckb_hn_sf_req_t r;
    l = pick_line();
    a = $urandom_range(NumAgents - 1);
    for (int k = 0; k < NumWays; k++) begin
      ment_t e;
      e = mdl[set_of(l)][k];
      if (e.valid && (e.tag == tag_of(l)) && e.ov && chance(50)) a = int'(e.own);
    end
    r = make_req(SF_REL, chance(50) ? KIND_WR_LINE : KIND_RELEASE, 0, a, l);
    return make_op(r, SrcFill, 0);
  endfunction

  // PARITY INJECTION
  int inj_fire_at[$];
  int next_inject;

  // WALK OBSERVATION
  int down_at[NumAgents];
  int up_due[NumAgents];
  int next_down;

  // MAIN CYCLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req <= '0;
      way_hold <= '0;
    end else begin
      op_t o;
      bit  ok;

      // taken operation
      if (req_valid && req_ready) begin
        op_t t;
        t = offer;
        t.masks[0] = mask_now();
        t.masks_seen = 0;
        for (int k = 0; k < recent_valid; k++) begin
          if (recent_set[k] == set_of(t.req.laddr)) same_set_takes++;
        end
        if ((recent_valid > 0) && (recent_set[0][BankW-1:0] == t.req.laddr[BankW-1:0])) begin
          same_bank_takes++;
        end
        for (int k = 3; k > 0; k--) recent_set[k] = recent_set[k-1];
        recent_set[0] = set_of(t.req.laddr);
        if (recent_valid < 4) recent_valid++;
        inflight.push_back(t);
        case (offer_from)
          1: void'(pend_rel.pop_front());
          2: void'(pend_fe.pop_front());
          3: void'(pend_acq.pop_front());
          4: void'(pend_dir.pop_front());
          default: ;
        endcase
      end else if (req_valid) begin
        held_cycles++;
      end

      // down masks seen while in flight
      foreach (inflight[i]) begin
        if ((inflight[i].masks[inflight[i].masks_seen] != mask_now()) &&
            (inflight[i].masks_seen < 3)) begin
          inflight[i].masks_seen++;
          inflight[i].masks[inflight[i].masks_seen] = mask_now();
        end
      end

      // result
      if (rsp_valid) begin
        check_result(rsp, o, ok);
        if (ok) begin
          if (o.src == SrcDirect) dir_rsp[o.id] = rsp;
          else if (drive_on) on_trk_result(o, rsp);
        end
      end
      if (evict_event) evict_events++;

      // trackers
      if (drive_on) drive_trackers();

      // next offer, release class first, then finals and evictions, then lookups
      offer_from = 0;
      if (pend_dir.size() != 0) begin
        offer = pend_dir[0];
        offer_from = 4;
      end else if (pend_rel.size() != 0) begin
        offer = pend_rel[0];
        offer_from = 1;
      end else if (pend_fe.size() != 0) begin
        offer = pend_fe[0];
        offer_from = 2;
      end else if (pend_acq.size() != 0) begin
        offer = pend_acq[pend_acq.size()>1?$urandom_range(1) : 0];
        if (offer.id != pend_acq[0].id) begin
          // a later lookup goes first while the head is held, as a table may offer any
          op_t x;
          x = pend_acq[1];
          pend_acq[1] = pend_acq[0];
          pend_acq[0] = x;
        end
        offer_from = 3;
      end else if (drive_on && (full_load || chance(fill_pct))) begin
        offer = fill_op();
        offer_from = 5;
      end
      req_valid <= (offer_from != 0);
      if (offer_from != 0) req <= offer.req;
      for (int t = 0; t < NumReqTrk; t++) way_hold[t] <= hold_tbl[t];
    end
  end

  // OBSERVERS
  always @(posedge clk) begin
    if (!rst_n) begin
      inj <= '0;
    end else begin
      if (!init_done && req_ready) fail("request taken before the reset walk ended");
      if (!init_done && rsp_valid) fail("result before the reset walk ended");
      if (fault.valid) begin
        faults_seen++;
        if (fault.code != HFC_SF_PAR) fail($sformatf("fault code %0d", fault.code));
        else if (inj_fire_at.size() == 0) fail("parity fault without an injection");
        else void'(inj_fire_at.pop_front());
      end
      if ((inj_fire_at.size() != 0) && (int'(now) > inj_fire_at[0] + FaultBound)) begin
        fail("no parity fault within 16 cycles of the injection");
        void'(inj_fire_at.pop_front());
      end
      if (inj_fire) begin
        if (!(inj.armed && (inj.point == HINJ_SF))) fail("injection fired while not armed");
        inj_fired++;
        inj_fire_at.push_back(now);
        inj.armed <= 1'b0;
      end else if (init_done && drive_on && start_on && (inject_every > 0) &&
                   (int'(now) >= next_inject) && !inj.armed) begin
        ckb_hn_inj_t x;
        x = '0;
        x.armed = 1'b1;
        x.point = HINJ_SF;
        x.bit_idx = 9'($urandom_range(RowBits - 1));
        inj <= x;
        next_inject = now + inject_every;
      end
      for (int a = 0; a < NumAgents; a++) begin
        if (walking[a] && walk_done[a] && (int'(now) > down_at[a])) begin
          int took;
          took = int'(now) - down_at[a];
          walking[a] = 1'b0;
          walks_done++;
          if (took > walk_max) walk_max = took;
          if ((walk_min == 0) || (took < walk_min)) walk_min = took;
          if (took > WalkBound) fail($sformatf("walk of agent %0d took %0d cycles", a, took));
          if (took < NumSets) fail($sformatf("walk of agent %0d done after %0d cycles", a, took));
          if (trace_on) $display("[%0d] walk of agent %0d done", now, a);
          // the model's copies of the agent are gone
          for (int s = 0; s < NumSets; s++) begin
            for (int k = 0; k < NumWays; k++) begin
              mdl[s][k].pres[a] = 1'b0;
              if (mdl[s][k].ov && (int'(mdl[s][k].own) == a)) mdl[s][k].ov = 1'b0;
            end
          end
          up_due[a] = now + $urandom_range(2, 60);
        end
        if (walking[a] && !walk_done[a] && (int'(now) == down_at[a] + WalkBound + 1)) begin
          fail($sformatf("walk of agent %0d not done after %0d cycles", a, WalkBound));
        end
        if (!walking[a] && !down[a] && init_done && !walk_done[a]) begin
          fail($sformatf("walk_done of agent %0d low with no walk", a));
        end
      end
    end
  end

  // DIRECTED HELPERS
  task automatic run_op(input ckb_hn_sf_req_t r, output ckb_hn_sf_rsp_t o);
    op_t x;
    int  guard;
    x = make_op(r, SrcDirect, 0);
    pend_dir.push_back(x);
    guard = 0;
    while (!dir_rsp.exists(
        x.id
    )) begin
      @(posedge clk);
      guard++;
      if (guard > 200) begin
        fail($sformatf("no result for %s line %h", r.op.name(), r.laddr));
        return;
      end
    end
    o = dir_rsp[x.id];
    dir_rsp.delete(x.id);
  endtask

  task automatic expect_res(string what, ckb_hn_sf_rsp_t o, ckb_hn_sf_res_e res);
    if (o.res != res) fail($sformatf("%s: result %s, expected %s", what, o.res.name(), res.name()));
  endtask

  task automatic acq(int t, int agent, ckb_hn_kind_e kind, logic [LineAddrW-1:0] l,
                     output ckb_hn_sf_rsp_t o);
    run_op(make_req(SF_ACQ, kind, t, agent, l), o);
    if (o.way_valid) begin
      hold_tbl[t].valid = 1'b1;
      hold_tbl[t].set   = set_of(l);
      hold_tbl[t].way   = o.way;
    end
  endtask

  task automatic fin(int t, int agent, ckb_hn_kind_e kind, logic [LineAddrW-1:0] l,
                     logic [NumAgents-1:0] ret, output ckb_hn_sf_rsp_t o);
    ckb_hn_sf_req_t r;
    r = make_req(SF_FINAL, kind, t, agent, l);
    r.way = hold_tbl[t].way;
    r.way_valid = hold_tbl[t].valid;
    r.returned = MaxAgents'(ret);
    run_op(r, o);
  endtask

  task automatic rel(int agent, logic [LineAddrW-1:0] l, output ckb_hn_sf_rsp_t o);
    run_op(make_req(SF_REL, KIND_WR_LINE, 0, agent, l), o);
  endtask

  task automatic release_hold(int t);
    hold_tbl[t].valid = 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  function automatic logic [LineAddrW-1:0] line(int tag, int set);
    return {TagW'(tag), SetW'(set)};
  endfunction

  // Every way of the listed sets, read by SF_EVICT and compared with the model
  task automatic sweep(bit all_sets);
    int sets[$];
    ckb_hn_sf_rsp_t o;
    if (all_sets) for (int s = 0; s < NumSets; s++) sets.push_back(s);
    else sets = pool_sets;
    foreach (sets[i]) begin
      for (int k = 0; k < NumWays; k++) begin
        ckb_hn_sf_req_t r;
        r = make_req(SF_EVICT, KIND_RD_ONCE, NumReqTrk, 0, line(0, sets[i]));
        r.way = WayW'(k);
        pend_dir.push_back(make_op(r, SrcDirect, 0));
      end
      while (pend_dir.size() > 16) @(posedge clk);
    end
    while ((pend_dir.size() != 0) || (inflight.size() != 0)) @(posedge clk);
    repeat (2) @(posedge clk);
    dir_rsp.delete();
  endtask

  // RESET
  task automatic reset_dut();
    int waited;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int s = 0; s < NumSets; s++) mdl[s] = '0;
    for (int t = 0; t < NumReqTrk; t++) begin
      hold_tbl[t] = '0;
      trk[t].st = TIdle;
      trk[t].has_way = 1'b0;
    end
    for (int e = 0; e < NumEvTrk; e++) ev_user[e] = -1;
    line_user.delete();
    inflight.delete();
    pend_rel.delete();
    pend_fe.delete();
    pend_acq.delete();
    pend_dir.delete();
    dir_rsp.delete();
    inj_fire_at.delete();
    walking = '0;
    down_want = '0;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > int'(InitBound) + 8) begin
        fail("reset walk did not end");
        return;
      end
    end
    if (waited > int'(InitBound)) fail($sformatf("reset walk took %0d cycles", waited));
    $display("hn_sf %s: reset walk ended %0d cycles after reset", test_name, waited);
  endtask

  // LINK-DOWN AND INJECTION DRIVERS
  // Link state changes are applied at the falling edge, so that the filter sees them from the next
  // rising edge whichever process asked for them.
  always @(negedge clk) down <= down_want;

  task automatic bring_down(int a);
    if (trace_on) $display("[%0d] agent %0d down", now, a);
    down_want[a] = 1'b1;
    walking[a] = 1'b1;
    down_at[a] = now;
    up_due[a] = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n && init_done && drive_on) begin
      int n_down;
      n_down = 0;
      for (int a = 0; a < NumAgents; a++) if (down_want[a]) n_down++;
      for (int a = 0; a < NumAgents; a++) begin
        if (down[a] && !walking[a] && (up_due[a] >= 0) && (int'(now) >= up_due[a])) begin
          down_want[a] = 1'b0;
        end
      end
      if ((walk_agents > 0) && start_on && (int'(now) >= next_down) && (n_down < walk_agents)) begin
        int a;
        a = $urandom_range(NumAgents - 1);
        if (!down_want[a]) bring_down(a);
        next_down = now + $urandom_range(1, down_gap_max);
      end
    end
  end

  // SETTINGS
  task automatic settings();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace_on = $test$plusargs("trace");
    run_cycles = 20000;
    start_pct = 20;
    fill_pct = 20;
    pending_pct = 40;
    hold_max = 40;
    snoop_max = 20;
    num_pool_sets = 6;
    tags_per_set = 12;
    walk_agents = 0;
    down_gap_max = 3000;
    inject_every = 0;
    reset_at = 0;
    full_load = 1'b0;
    sweep_all = 1'b0;
    case (test_name)
      "rules", "hn1", "victimline", "reset": ;
      "random": ;
      "hazard": begin
        num_pool_sets = 1;
        tags_per_set = 6;
        start_pct = 40;
        fill_pct = 60;
        hold_max = 8;
        snoop_max = 4;
      end
      "bank": begin
        num_pool_sets = 8;  // all in bank 0
        tags_per_set = 9;
        start_pct = 40;
        full_load = 1'b1;
        hold_max = 10;
      end
      "full": begin
        num_pool_sets = 3;
        tags_per_set = 24;
        start_pct = 30;
        hold_max = 120;
        pending_pct = 70;
      end
      "walk": begin
        // many sets, so that offers are seldom held and the walk lives on its forced slots
        run_cycles = 40000;
        num_pool_sets = 256;
        tags_per_set = 10;
        start_pct = 30;
        walk_agents = 1;
        down_gap_max = 4000;
        full_load = 1'b1;
        sweep_all = 1'b1;
      end
      "walkbank": begin
        // every operation in one bank, so that the walk's reads in that bank meet its writes
        run_cycles = 40000;
        num_pool_sets = 8;
        tags_per_set = 9;
        start_pct = 40;
        hold_max = 10;
        walk_agents = 1;
        down_gap_max = 4000;
        full_load = 1'b1;
        sweep_all = 1'b1;
      end
      "multiwalk": begin
        run_cycles = 40000;
        num_pool_sets = 32;
        tags_per_set = 10;
        start_pct = 30;
        walk_agents = 3;
        down_gap_max = 1500;
        full_load = 1'b1;
        sweep_all = 1'b1;
      end
      "parity": begin
        run_cycles = 20000;
        inject_every = 700;
        full_load = 1'b1;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    pool_sets.delete();
    for (int k = 0; k < num_pool_sets; k++) begin
      if ((test_name == "bank") || (test_name == "walkbank")) pool_sets.push_back(k * NumBanks * 5);
      else if (test_name == "hazard") pool_sets.push_back(77);
      else if (num_pool_sets > 16) pool_sets.push_back($urandom_range(NumSets - 1));
      else pool_sets.push_back((k * 37 + 5) % NumSets);
    end
  endtask

  // DIRECTED TESTS
  localparam int SetA = 9;
  localparam int SetB = 14;

  task automatic test_rules();
    ckb_hn_sf_rsp_t o;
    logic [LineAddrW-1:0] l0;
    logic [LineAddrW-1:0] l1;
    l0 = line(5, SetA);
    l1 = line(6, SetA);
    // miss, allocate, hit
    acq(0, 0, KIND_RD_SHARED, l0, o);
    expect_res("read-shared miss", o, SFR_DONE);
    if (!o.way_valid || o.hit) fail("read-shared miss takes no way");
    release_hold(0);
    acq(1, 1, KIND_RD_SHARED, l0, o);
    expect_res("read-shared hit", o, SFR_DONE);
    release_hold(1);
    // get-ownership snoops both sharers
    acq(2, 2, KIND_GET_OWN, l0, o);
    expect_res("get-ownership of a shared line", o, SFR_SNOOP);
    if (o.sharers[NumAgents-1:0] != 4'b0011) fail("get-ownership sees the wrong sharers");
    fin(2, 2, KIND_GET_OWN, l0, 4'b0011, o);
    expect_res("final of get-ownership", o, SFR_DONE);
    release_hold(2);
    // read-once snoops the owner, the owner's message meets the held way, final frees it
    acq(3, 3, KIND_RD_ONCE, l0, o);
    expect_res("read-once of an owned line", o, SFR_SNOOP);
    rel(2, l0, o);
    expect_res("owner's write-line during the read-once", o, SFR_APPLIED);
    if (o.freed) fail("a held way was freed by a release-class message");
    fin(3, 3, KIND_RD_ONCE, l0, '0, o);
    if (!o.freed) fail("final of the read-once left an empty entry");
    release_hold(3);
    // read-unique miss, then get-ownership from the owner waits
    acq(4, 1, KIND_RD_UNIQUE, l0, o);
    expect_res("read-unique miss", o, SFR_DONE);
    release_hold(4);
    acq(5, 1, KIND_GET_OWN, l0, o);
    expect_res("get-ownership from the owner", o, SFR_WAIT);
    if (!o.way_valid) fail("SFR_WAIT holds no way");
    rel(1, l0, o);
    expect_res("owner's release", o, SFR_APPLIED);
    if (o.freed) fail("the owner's release freed the way its waiting request holds");
    acq(5, 1, KIND_GET_OWN, l0, o);
    expect_res("get-ownership again", o, SFR_DONE);
    release_hold(5);
    // stale messages
    rel(3, l0, o);
    expect_res("write-line from another agent", o, SFR_STALE);
    rel(3, l1, o);
    expect_res("write-line of an uncached line", o, SFR_STALE);
    // read-once from the owner neither waits nor snoops, the owner's release leaves the way
    acq(6, 1, KIND_RD_ONCE, l0, o);
    expect_res("read-once from the owner", o, SFR_DONE);
    rel(1, l0, o);
    expect_res("owner's release under a read-once", o, SFR_APPLIED);
    if (o.freed) fail("a held way was freed");
    release_hold(6);
    // read-once miss takes no way
    acq(7, 2, KIND_RD_ONCE, l1, o);
    expect_res("read-once miss", o, SFR_DONE);
    if (o.way_valid) fail("read-once miss holds a way");
    // the empty way left behind counts as free: fill the set, the ninth line still allocates
    for (int k = 0; k < NumWays - 1; k++) begin
      acq(8, k % NumAgents, KIND_RD_UNIQUE, line(20 + k, SetA), o);
      expect_res("fill", o, SFR_DONE);
      release_hold(8);
    end
    acq(8, 0, KIND_RD_SHARED, line(40, SetA), o);
    expect_res("allocation of the empty way", o, SFR_DONE);
    if (!o.way_valid) fail("no way for the last free way");
    else orphan_reuse++;
    release_hold(8);
    // set full: victim, eviction read, final hand-over
    acq(9, 2, KIND_GET_OWN, line(41, SetA), o);
    expect_res("lookup in a full set", o, SFR_VICTIM);
    if (o.way_valid) begin
      logic [LineAddrW-1:0] v;
      logic [NumAgents-1:0] holders;
      v = o.victim_laddr;
      run_op(make_req(SF_EVICT, KIND_GET_OWN, NumReqTrk, 2, v), o);
      holders = o.sharers[NumAgents-1:0];
      if (o.owner_valid) holders |= abit(o.owner);
      fin(9, 2, KIND_GET_OWN, line(41, SetA), holders, o);
      expect_res("hand-over", o, SFR_DONE);
      release_hold(9);
      acq(10, 3, KIND_RD_SHARED, v, o);
      expect_res("victim line after the eviction", o, SFR_VICTIM);
      if (o.hit) fail("the victim line is still there");
      release_hold(10);
    end
    // every way held: full
    for (int k = 0; k < NumWays; k++) begin
      hold_tbl[11+k].valid = 1'b1;
      hold_tbl[11+k].set   = SetW'(SetA);
      hold_tbl[11+k].way   = WayW'(k);
    end
    repeat (2) @(posedge clk);
    acq(20, 1, KIND_RD_SHARED, line(50, SetA), o);
    expect_res("lookup with every way held", o, SFR_FULL);
    for (int k = 0; k < NumWays; k++) hold_tbl[11+k].valid = 1'b0;
    repeat (2) @(posedge clk);
    // a down agent's bits are masked and never set
    acq(21, 0, KIND_RD_SHARED, line(60, SetB), o);
    release_hold(21);
    acq(21, 1, KIND_RD_SHARED, line(60, SetB), o);
    release_hold(21);
    bring_down(1);
    repeat (2) @(posedge clk);
    acq(22, 2, KIND_GET_OWN, line(60, SetB), o);
    expect_res("get-ownership with a down sharer", o, SFR_SNOOP);
    if (o.sharers[1]) fail("a down agent's bit is visible");
    fin(22, 2, KIND_GET_OWN, line(60, SetB), 4'b0001, o);
    release_hold(22);
    acq(23, 1, KIND_RD_SHARED, line(61, SetB), o);
    expect_res("read-shared of a down agent", o, SFR_DONE);
    if (o.way_valid) fail("a down agent's read-shared took a way");
    wait (!walking[1]);
    down_want[1] = 1'b0;
    repeat (4) @(posedge clk);
    acq(24, 1, KIND_RD_SHARED, line(60, SetB), o);
    expect_res("read-shared of the owned line after the walk", o, SFR_SNOOP);
    release_hold(24);
  endtask

  // HN1: the victim's owner writes back while its way is held for the eviction
  task automatic test_hn1();
    ckb_hn_sf_rsp_t o;
    logic [LineAddrW-1:0] v;
    int victim_owner;
    for (int k = 0; k < NumWays; k++) begin
      acq(0, k % 3, KIND_GET_OWN, line(100 + k, SetA), o);
      release_hold(0);
    end
    acq(1, 3, KIND_RD_SHARED, line(200, SetA), o);
    expect_res("ninth line", o, SFR_VICTIM);
    if (!o.way_valid) return;
    v = o.victim_laddr;
    run_op(make_req(SF_EVICT, KIND_RD_SHARED, NumReqTrk, 3, v), o);
    if (!o.owner_valid) fail("victim has no owner");
    victim_owner = int'(o.owner);
    // owner answered PENDING and writes back
    rel(victim_owner, v, o);
    expect_res("victim owner's write-line", o, SFR_APPLIED);
    if (o.freed) fail("HN1: the eviction's way was freed by the write-line");
    hn1_count++;
    // a third line of the set must not take the reserved way
    acq(2, 0, KIND_RD_SHARED, line(201, SetA), o);
    if (o.way_valid && (o.way == hold_tbl[1].way)) fail("HN1: the reserved way was taken");
    if (o.way_valid) release_hold(2);
    fin(1, 3, KIND_RD_SHARED, line(200, SetA), '0, o);
    expect_res("hand-over after HN1", o, SFR_DONE);
    if (o.freed) fail("hand-over freed the way");
    release_hold(1);
    acq(3, 2, KIND_GET_OWN, line(200, SetA), o);
    expect_res("get-ownership of the handed-over line", o, SFR_SNOOP);
    if (o.sharers[NumAgents-1:0] != 4'b1000) fail("handed-over line lost its sharer");
    fin(3, 2, KIND_GET_OWN, line(200, SetA), 4'b1000, o);
    release_hold(3);
    acq(4, 1, KIND_RD_SHARED, v, o);
    if (o.hit) fail("HN1: the victim line is still recorded");
    if (o.way_valid) release_hold(4);
  endtask

  // A victim whose line has an active request that has not looked up yet: that request hits the
  // reserved way, and the eviction runs after it and takes what it left
  task automatic test_victimline();
    ckb_hn_sf_rsp_t o;
    logic [LineAddrW-1:0] v;
    logic [NumAgents-1:0] holders;
    int reader;
    for (int k = 0; k < NumWays; k++) begin
      acq(0, k % 3, KIND_GET_OWN, line(400 + k, SetB), o);
      release_hold(0);
    end
    acq(1, 3, KIND_RD_SHARED, line(500, SetB), o);
    expect_res("lookup in a full set", o, SFR_VICTIM);
    if (!o.way_valid) return;
    v = o.victim_laddr;
    reader = (int'(o.owner) + 1) % 3;
    acq(2, reader, KIND_RD_SHARED, v, o);
    expect_res("read-shared of the victim line", o, SFR_SNOOP);
    if (!o.hit || (o.way != hold_tbl[1].way)) fail("the victim line's request missed its way");
    rel(int'(o.owner), v, o);
    expect_res("victim owner's write-line", o, SFR_APPLIED);
    if (o.freed) fail("a way held by two trackers was freed");
    fin(2, reader, KIND_RD_SHARED, v, '0, o);
    expect_res("final of the victim line's request", o, SFR_DONE);
    if (o.freed) fail("the final freed a way another tracker holds");
    release_hold(2);
    run_op(make_req(SF_EVICT, KIND_RD_SHARED, NumReqTrk, 3, v), o);
    holders = o.sharers[NumAgents-1:0];
    if (holders != abit(AgentW'(reader))) fail("the eviction does not see the new sharer");
    fin(1, 3, KIND_RD_SHARED, line(500, SetB), holders, o);
    expect_res("hand-over", o, SFR_DONE);
    release_hold(1);
    acq(3, 1, KIND_RD_SHARED, v, o);
    if (o.hit) fail("the victim line is still recorded");
    if (o.way_valid) release_hold(3);
  endtask

  // RANDOM TRAFFIC
  task automatic run_random();
    int end_at;
    int guard;
    drive_on = 1'b1;
    start_on = 1'b1;
    end_at = now + run_cycles;
    next_down = now + 500;
    next_inject = now + 300;
    while (int'(now) < end_at) begin
      @(posedge clk);
      if ((reset_at != 0) && (int'(now) == reset_at)) begin
        drive_on = 1'b0;
        reset_dut();
        drive_on = 1'b1;
      end
    end
    start_on = 1'b0;
    guard = 0;
    // drain: every tracker ends, every agent comes up again
    while (!trackers_idle() || (pend_rel.size() != 0) || (pend_fe.size() != 0) ||
           (pend_acq.size() != 0) || (inflight.size() != 0) || ((down | walking) != '0)) begin
      @(posedge clk);
      guard++;
      if (guard == WalkBound + 20000) begin
        for (int t = 0; t < NumReqTrk; t++) begin
          if (trk[t].st != TIdle) begin
            fail($sformatf("tracker %0d stuck in state %0d, line %h", t, trk[t].st, trk[t].laddr));
          end
        end
        break;
      end
    end
    drive_on = 1'b0;
    repeat (8) @(posedge clk);
    while (inj.armed) @(posedge clk);
    sweep(sweep_all);
  endtask

  // ERROR LIMIT
  // A run that has gone wrong stops early, so that a broken design does not fill the disk with logs.
  localparam int unsigned ErrorLimit = 200;

  initial begin
    wait (errors >= ErrorLimit);
    $display("hn_sf %s: 0 passed, 1 failed (stopped at %0d errors)", test_name, errors);
    $fatal(1, "hn_sf %s stopped at the error limit", test_name);
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (400000) @(posedge clk);
    fail("cycle watchdog");
    $display("hn_sf %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    rst_n = 1'b0;
    req_valid = 1'b0;
    down_want = '0;
    walking = '0;
    drive_on = 1'b0;
    start_on = 1'b0;
    for (int e = 0; e < NumEvTrk; e++) ev_user[e] = -1;
    settings();
    reset_dut();
    // the reset walk leaves every way empty
    sweep(1'b1);
    held_cycles = 0;
    same_set_takes = 0;
    same_bank_takes = 0;
    case (test_name)
      "rules": test_rules();
      "hn1": test_hn1();
      "victimline": test_victimline();
      "reset": begin
        reset_at   = now + 3000;
        run_cycles = 8000;
        sweep_all  = 1'b1;
        run_random();
      end
      default: run_random();
    endcase
    repeat (10) @(posedge clk);
    $display("hn_sf %s: %0d results (acq %0d rel %0d final %0d evict %0d)", test_name, results_seen,
             op_count[SF_ACQ], op_count[SF_REL], op_count[SF_FINAL], op_count[SF_EVICT]);
    $display("hn_sf %s: done %0d snoop %0d wait %0d victim %0d full %0d applied %0d stale %0d",
             test_name, res_count[SFR_DONE], res_count[SFR_SNOOP], res_count[SFR_WAIT],
             res_count[SFR_VICTIM], res_count[SFR_FULL], res_count[SFR_APPLIED],
             res_count[SFR_STALE]);
    $display("hn_sf %s: freed %0d, held offers %0d, same-set takes %0d, same-bank takes %0d",
             test_name, freed_count, held_cycles, same_set_takes, same_bank_takes);
    $display("hn_sf %s: HN1 %0d, ghost misses %0d, early-mask views %0d", test_name, hn1_count,
             ghost_misses, view_alt);
    if (walks_done != 0) begin
      $display("hn_sf %s: %0d walks, %0d to %0d cycles (bound %0d)", test_name, walks_done,
               walk_min, walk_max, WalkBound);
    end
    if (inject_every != 0) begin
      $display("hn_sf %s: %0d injections fired, %0d parity results, %0d faults", test_name,
               inj_fired, par_err_seen, faults_seen);
    end
    // each test must reach its case
    case (test_name)
      "hazard": if (same_set_takes < 50) fail("too few same-set operations");
      "bank": if (same_bank_takes < 200) fail("too few same-bank operations");
      "full": begin
        if (res_count[SFR_VICTIM] < 20) fail("too few victims");
        if (res_count[SFR_FULL] == 0) fail("no full set seen");
        if (hn1_count == 0) fail("no release-class message met an eviction");
      end
      "random": if (hn1_count == 0) fail("no release-class message met an eviction");
      "walk", "multiwalk", "walkbank": if (walks_done < 4) fail("too few walks");
      "parity": begin
        if (inj_fired < 10) fail("too few injections");
        if (faults_seen != inj_fired) fail("faults and injections differ");
        if (par_err_seen != inj_fired) fail("parity results and injections differ");
      end
      default: ;
    endcase
    if (evict_events != res_count[SFR_VICTIM]) begin
      fail($sformatf("%0d eviction events for %0d victims", evict_events, res_count[SFR_VICTIM]));
    end
    if (errors == 0) $display("hn_sf %s: 1 passed, 0 failed", test_name);
    else $display("hn_sf %s: 0 passed, 1 failed (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
