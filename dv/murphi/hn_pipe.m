-- Cycle model of the home node's snoop-filter pipeline, one set of two ways,
-- three lines and two agents.
-- Every firing of a cycle rule is one clock of the filter's five stages, the
-- transaction table, the walk and its budget, with at most one outside event
-- in it: a request, a release-class message sent or leaving the agent port,
-- a snoop answer, an answer leaving, or the link-down of agent 1. The
-- table offers its highest-priority ready operation every cycle.
-- Agents answer snoops under A4 and release an owned line at any time. A
-- reference directory follows the outcome at message level and is compared
-- with the filter.
--
-- The model is written for two sets in one bank (SETS 2, LINES 4, the
-- fourth line in set 1 and taken by agent 1 with get-ownership only), but
-- that size ran past 300 s, so it runs with one set. With one set the bank
-- hold never fires, because the set hold over S1 to S3 already keeps S1 off
-- the bank that S4 writes, and the walk never needs a forced slot, because
-- from a budget of 4 every operation of the table is refused and the
-- pipeline drains before the budget reaches zero. Two sets in two banks
-- would not reach the bank hold either, for the same reason.
--
-- Left out: read-once and read-unique (read-unique decides like
-- get-ownership), memory, write entries and write-lines beyond their
-- release, parity errors, the reset walk (the model starts after it), the
-- overtaking of an answer by a snoop, two outside events in one cycle, a
-- request of agent 1 while its link goes down, a second link-down, more
-- than one eviction tracker, the round-robin order inside the table's
-- priority classes (lowest first here), the table's two-entry slice in
-- front of the filter (a held offer), and retries after SFR_FULL per set
-- (a FULL tracker retries whenever a tracker holding a way ends). With two
-- agents and three lines no request finds every way held, so SFR_FULL is
-- never reached.

const
  AGENTS: 2;
  NONE: 2;            -- no agent
  WAYS: 2;
  SETS: 1;
  LINES: 3;           -- lines 0 to 2 in set 0, a fourth in set 1
  REQ_TRACKERS: 2;    -- one per agent
  EVICTION: 2;        -- tracker number of the eviction tracker
  OFFERS: 5;          -- SF_REL of agent 0 or 1, then trackers 0 to 2
  NO_OFFER: 5;
  WALK_GAP: 8;
  BUDGET_FULL: 7;
  BUDGET_RESERVE: 4;
  BUDGET_MIN: -16;
  LATE_MOST: 3;       -- cycles a forced walk slot may come after it is due

type
  agent_t: 0..AGENTS-1;
  agent_sel_t: 0..NONE;
  line_t: 0..LINES-1;
  set_t: 0..SETS-1;
  way_t: 0..WAYS-1;
  way_sel_t: 0..WAYS;
  trk_t: 0..REQ_TRACKERS;        -- request trackers, then the eviction tracker
  offer_t: 0..OFFERS;
  kind_t: enum { K_RS, K_GO };

  way_entry_t: record
    valid: boolean;
    tag: line_t;
    present: array [agent_t] of boolean;
    owner: agent_sel_t;
  end;

  row_t: array [way_t] of way_entry_t;

  result_t: enum { R_NONE, R_DONE, R_SNOOP, R_WAIT, R_VICTIM, R_FULL, R_APPLIED, R_STALE, R_HOLDERS };

  op_kind_t: enum { OP_NONE, OP_ACQ, OP_REL, OP_FINAL, OP_EVICT, OP_WALK };

  op_t: record
    kind: op_kind_t;
    set: set_t;
    trk: trk_t;
    agent: agent_t;
    line: line_t;
    way: way_t;
    fin: boolean;            -- walk: the down agent's walk ends here
    data: row_t;             -- the row as read in S1, then as written in S4
    busy: array [way_t] of boolean;
    we: boolean;
    res: result_t;
    res_way: way_sel_t;
    res_owner: agent_sel_t;
    res_holders: array [agent_t] of boolean;
    res_victim: line_t;
  end;

  tstate_t: enum {
    T_IDLE,
    T_QUEUED,    -- behind another tracker of its line
    T_ACQ,       -- SF_ACQ to send
    T_PIPE,      -- operation in the pipeline
    T_WAIT,      -- H5
    T_FULL,
    T_VICTIM,    -- way held, waits for the hand-over
    T_EVICT,     -- eviction tracker: SF_EVICT to send
    T_SNOOP,
    T_FINAL,     -- SF_FINAL to send
    T_ANSWER     -- final state written, answer on its way
  };

  tracker_t: record
    st: tstate_t;
    agent: agent_t;          -- requester
    line: line_t;
    kind: kind_t;
    way: way_sel_t;          -- held way
    view_owner: agent_sel_t;
    snooped: array [agent_t] of boolean;
    returned: array [agent_t] of boolean;
    owner_wait: boolean;
    requester: trk_t;        -- eviction tracker: the request it serves
  end;

  ref_t: record
    present: array [agent_t] of boolean;
    owner: agent_sel_t;
  end;

var
  ram: array [set_t] of row_t;
  s1: op_t;
  s2: op_t;
  s3: op_t;
  s4: op_t;
  rot: way_t;                                -- victim search starts here

  trk: array [trk_t] of tracker_t;
  rel_port: array [agent_t] of boolean;      -- release-class message in the agent port
  rel_q: array [agent_t] of boolean;         -- SF_REL ready in the table
  rel_line: array [agent_t] of line_t;
  rel_sent: array [agent_t] of array [line_t] of boolean;
  snp_out: array [agent_t] of array [trk_t] of boolean;
  owns: array [agent_t] of array [line_t] of boolean;
  shares: array [agent_t] of array [line_t] of boolean;
  ref: array [line_t] of ref_t;
  way_freed: boolean;                        -- a tracker holding a way ended

  -- walk of agent 1
  down_i: boolean;
  down_q: boolean;
  joined: boolean;
  fin_pend: boolean;
  start: set_t;
  ptr: set_t;
  budget: BUDGET_MIN..BUDGET_FULL;
  drops_left: 0..1;

-- HELPERS

function set_of(l: line_t): set_t;
begin
  if l >= 3 then
    return SETS - 1;
  end;
  return 0;
end;

function masked(a: agent_t): boolean;
begin
  return a = 1 & (down_i | joined);
end;

procedure clear_op(var op: op_t);
begin
  undefine op;
  op.kind := OP_NONE;
end;

procedure free_tracker(t: trk_t);
begin
  undefine trk[t];
  trk[t].st := T_IDLE;
  trk[t].way := WAYS;
end;

procedure free_way(var e: way_entry_t);
begin
  undefine e;
  e.valid := false;
end;

-- The entry as a lookup sees it, the down agent's bits masked.
procedure visible(var e: way_entry_t; mask: boolean);
begin
  if e.valid & mask then
    e.present[1] := false;
    if e.owner = 1 then
      e.owner := NONE;
    end;
  end;
end;

function holders_left(e: way_entry_t): boolean;
begin
  if e.owner != NONE then
    return true;
  end;
  for a: agent_t do
    if e.present[a] then
      return true;
    end;
  end;
  return false;
end;

-- way_hold of the request trackers as S1 sees it. An SF_FINAL does not count
-- its own holder's way, and the hand-over's holder is the requester.
function busy_for(op: op_t; w: way_t): boolean;
var holder: trk_t;
begin
  holder := EVICTION;
  if op.kind = OP_FINAL then
    if op.trk = EVICTION then
      holder := trk[EVICTION].requester;
    else
      holder := op.trk;
    end;
  end;
  for t: 0..REQ_TRACKERS-1 do
    if trk[t].st != T_IDLE & trk[t].way = w & set_of(trk[t].line) = op.set & t != holder then
      return true;
    end;
  end;
  return false;
end;

function active_on(l: line_t; me: trk_t): boolean;
begin
  for t: trk_t do
    if t != me & trk[t].st != T_IDLE & trk[t].st != T_QUEUED & trk[t].line = l then
      return true;
    end;
  end;
  return false;
end;

procedure ref_drop(a: agent_t; l: line_t);
begin
  ref[l].present[a] := false;
  if ref[l].owner = a then
    ref[l].owner := NONE;
  end;
end;

procedure ref_record(t: trk_t);
var l: line_t;
begin
  l := trk[t].line;
  if trk[t].kind = K_GO then
    for b: agent_t do
      ref[l].present[b] := false;
    end;
    ref[l].owner := trk[t].agent;
  else
    ref[l].present[trk[t].agent] := true;
    ref[l].owner := NONE;
  end;
end;

-- A tracker ends: a queued tracker of its line becomes active.
procedure end_tracker(t: trk_t);
var l: line_t;
begin
  l := trk[t].line;
  if trk[t].way != WAYS then
    way_freed := true;
  end;
  free_tracker(t);
  for u: trk_t do
    if trk[u].st = T_QUEUED & trk[u].line = l then
      if u = EVICTION then
        trk[u].st := T_EVICT;
      else
        trk[u].st := T_ACQ;
      end;
      return;
    end;
  end;
end;

-- Final state of tracker t's kind written over e.
procedure final_state(var e: way_entry_t; t: trk_t);
begin
  if trk[t].kind = K_GO then
    for b: agent_t do
      e.present[b] := false;
    end;
    e.owner := trk[t].agent;
  else
    e.present[trk[t].agent] := true;
    e.owner := NONE;
  end;
end;

-- S2 and S3: lookup, decision and the row to write.
procedure decide(var op: op_t; mask: boolean);
var hit: way_sel_t;
    free: way_sel_t;
    idle: way_sel_t;
    idle_upper: way_sel_t;
    v: way_entry_t;
    r: trk_t;
    changed: boolean;
begin
  op.res := R_NONE;
  op.res_way := WAYS;
  op.res_owner := NONE;
  op.we := false;
  for a: agent_t do
    op.res_holders[a] := false;
  end;

  -- compare and picks
  hit := WAYS;
  free := WAYS;
  idle := WAYS;
  idle_upper := WAYS;
  for w: way_t do
    v := op.data[w];
    visible(v, mask);
    if op.kind != OP_WALK then
      if v.valid & v.tag = op.line & hit = WAYS then
        hit := w;
      end;
    end;
    if (!v.valid | (!holders_left(v) & !op.busy[w])) & free = WAYS then
      free := w;
    end;
    if v.valid & !op.busy[w] then
      if idle = WAYS then
        idle := w;
      end;
      if w >= rot & idle_upper = WAYS then
        idle_upper := w;
      end;
    end;
  end;
  if idle_upper != WAYS then
    idle := idle_upper;
  end;

  switch op.kind
  case OP_ACQ:
    if hit != WAYS then
      v := op.data[hit];
      visible(v, mask);
      if v.owner = op.agent then
        op.res := R_WAIT;
      else
        op.res_way := hit;
        op.res_owner := v.owner;
        for b: agent_t do
          if b != op.agent & (v.owner = b | (trk[op.trk].kind = K_GO & v.present[b])) then
            op.res_holders[b] := true;
            op.res := R_SNOOP;
          end;
        end;
        if op.res != R_SNOOP then
          op.res := R_DONE;
          op.we := true;
          final_state(v, op.trk);
          op.data[hit] := v;
        end;
      end;
    elsif free != WAYS then
      op.res := R_DONE;
      op.res_way := free;
      op.we := true;
      op.data[free].valid := true;
      op.data[free].tag := op.line;
      for b: agent_t do
        op.data[free].present[b] := false;
      end;
      op.data[free].owner := NONE;
      final_state(op.data[free], op.trk);
    elsif idle != WAYS then
      op.res := R_VICTIM;
      op.res_way := idle;
      op.res_victim := op.data[idle].tag;
    else
      op.res := R_FULL;
    end;

  case OP_REL:
    op.res := R_STALE;
    if hit != WAYS then
      v := op.data[hit];
      visible(v, mask);
      if v.owner = op.agent then
        op.res := R_APPLIED;
        op.res_way := hit;
        op.we := true;
        v.owner := NONE;
        op.data[hit] := v;
        if !holders_left(v) & !op.busy[hit] then
          free_way(op.data[hit]);
        end;
      end;
    end;

  case OP_FINAL:
    op.res := R_DONE;
    op.res_way := op.way;
    op.we := true;
    v := op.data[op.way];
    visible(v, mask);
    if v.valid & v.tag = op.line then
      for b: agent_t do
        if trk[op.trk].returned[b] then
          v.present[b] := false;
          if v.owner = b then
            v.owner := NONE;
          end;
        end;
      end;
    else
      -- hand-over: the victim's state is gone
      undefine v;
      v.valid := true;
      v.tag := op.line;
      for b: agent_t do
        v.present[b] := false;
      end;
      v.owner := NONE;
    end;
    if op.trk = EVICTION then
      r := trk[EVICTION].requester;
    else
      r := op.trk;
    end;
    final_state(v, r);
    op.data[op.way] := v;
    if !holders_left(v) & !op.busy[op.way] then
      free_way(op.data[op.way]);
    end;

  case OP_EVICT:
    assert op.data[op.way].valid & op.data[op.way].tag = op.line "eviction reads a way that lost its victim";
    v := op.data[op.way];
    visible(v, mask);
    op.res := R_HOLDERS;
    op.res_way := op.way;
    op.res_owner := v.owner;
    for b: agent_t do
      op.res_holders[b] := v.present[b] | v.owner = b;
    end;

  case OP_WALK:
    for w: way_t do
      v := op.data[w];
      visible(v, mask);
      changed := v.valid & (v.owner != op.data[w].owner | v.present[1] != op.data[w].present[1]);
      if v.valid & !holders_left(v) & !op.busy[w] then
        free_way(v);
        changed := true;
      end;
      if changed then
        op.we := true;
      end;
      op.data[w] := v;
    end;
  end;
end;

startstate
begin
  for s: set_t do
    for w: way_t do
      free_way(ram[s][w]);
    end;
  end;
  clear_op(s1);
  clear_op(s2);
  clear_op(s3);
  clear_op(s4);
  rot := 0;
  for t: trk_t do
    free_tracker(t);
  end;
  for a: agent_t do
    rel_q[a] := false;
    rel_port[a] := false;
    undefine rel_line[a];
    for l: line_t do
      rel_sent[a][l] := false;
      owns[a][l] := false;
      shares[a][l] := false;
    end;
    for t: trk_t do
      snp_out[a][t] := false;
    end;
  end;
  for l: line_t do
    for a: agent_t do
      ref[l].present[a] := false;
    end;
    ref[l].owner := NONE;
  end;
  way_freed := false;
  down_i := false;
  down_q := false;
  joined := false;
  fin_pend := false;
  start := 0;
  ptr := 0;
  budget := BUDGET_FULL;
  drops_left := 1;
end;

-- TABLE

-- The table takes the result that S4 presents.
procedure take_result(op: op_t);
var t: trk_t;
    r: trk_t;
begin
  t := op.trk;
  switch op.res
  case R_DONE:
    if t = EVICTION then
      r := trk[t].requester;
      for b: agent_t do
        assert !ref[trk[t].line].present[b] & ref[trk[t].line].owner != b
          "eviction hands over a way whose line still has a holder";
      end;
      ref_record(r);
      trk[r].st := T_ANSWER;
      end_tracker(t);
    else
      if op.kind = OP_ACQ then
        trk[t].way := op.res_way;
      end;
      ref_record(t);
      trk[t].st := T_ANSWER;
    end;
  case R_SNOOP, R_HOLDERS:
    if op.kind = OP_ACQ then
      trk[t].way := op.res_way;
    end;
    trk[t].view_owner := op.res_owner;
    trk[t].owner_wait := false;
    for b: agent_t do
      trk[t].returned[b] := false;
      trk[t].snooped[b] := op.res_holders[b] & !masked(b);
      if trk[t].snooped[b] then
        snp_out[b][t] := true;
      end;
    end;
    trk[t].st := T_SNOOP;
  case R_WAIT:
    trk[t].st := T_WAIT;
  case R_VICTIM:
    if trk[EVICTION].st = T_IDLE then
      trk[t].way := op.res_way;
      trk[t].st := T_VICTIM;
      trk[EVICTION].line := op.res_victim;
      trk[EVICTION].agent := op.agent;
      trk[EVICTION].requester := t;
      trk[EVICTION].way := WAYS;
      trk[EVICTION].view_owner := NONE;
      trk[EVICTION].owner_wait := false;
      for b: agent_t do
        trk[EVICTION].snooped[b] := false;
        trk[EVICTION].returned[b] := false;
      end;
      if active_on(op.res_victim, EVICTION) then
        trk[EVICTION].st := T_QUEUED;
      else
        trk[EVICTION].st := T_EVICT;
      end;
    else
      trk[t].st := T_FULL;
    end;
  case R_FULL:
    trk[t].st := T_FULL;
  case R_APPLIED:
    -- every tracker of the line drops the agent from its owner view
    rel_sent[op.agent][op.line] := false;
    if ref[op.line].owner = op.agent then
      ref[op.line].owner := NONE;
    end;
    for u: trk_t do
      if trk[u].st != T_IDLE & trk[u].st != T_QUEUED & trk[u].line = op.line then
        if trk[u].view_owner = op.agent then
          trk[u].view_owner := NONE;
          trk[u].owner_wait := false;
        end;
        if trk[u].st = T_WAIT & trk[u].agent = op.agent then
          trk[u].st := T_ACQ;
        end;
      end;
    end;
  case R_STALE:
    -- one of a down agent already in the pipeline comes back stale
    if !masked(op.agent) then
      error "stale release-class message from an agent that keeps A3";
    end;
  end;
end;

-- A tracker whose snoops are answered and whose owner wait is over goes on.
procedure snoops_done();
begin
  for t: trk_t do
    if trk[t].st = T_SNOOP & !trk[t].owner_wait then
      if forall b: agent_t do !trk[t].snooped[b] end then
        trk[t].st := T_FINAL;
      end;
    end;
  end;
end;

function offer_ready(o: offer_t): boolean;
var t: trk_t;
begin
  if o = NO_OFFER then
    return false;
  end;
  if o < AGENTS then
    return rel_q[o];
  end;
  t := o - AGENTS;
  return trk[t].st = T_FINAL | trk[t].st = T_EVICT | (t != EVICTION & trk[t].st = T_ACQ);
end;

-- SF_REL, then SF_FINAL or SF_EVICT, then SF_ACQ, lowest first in a class.
function best_offer(): offer_t;
begin
  for a: agent_t do
    if rel_q[a] then
      return a;
    end;
  end;
  for t: trk_t do
    if trk[t].st = T_FINAL | trk[t].st = T_EVICT then
      return AGENTS + t;
    end;
  end;
  for t: trk_t do
    if offer_ready(AGENTS + t) then
      return AGENTS + t;
    end;
  end;
  return NO_OFFER;
end;

procedure build_offer(o: offer_t; var op: op_t);
var t: trk_t;
    r: trk_t;
begin
  clear_op(op);
  if o = NO_OFFER then
    return;
  end;
  if o < AGENTS then
    op.kind := OP_REL;
    op.agent := o;
    op.line := rel_line[o];
    op.trk := EVICTION;
  else
    t := o - AGENTS;
    op.trk := t;
    op.line := trk[t].line;
    op.agent := trk[t].agent;
    if trk[t].st = T_ACQ then
      op.kind := OP_ACQ;
    elsif trk[t].st = T_EVICT then
      op.kind := OP_EVICT;
      op.way := trk[trk[t].requester].way;
    elsif t = EVICTION then
      r := trk[t].requester;
      op.kind := OP_FINAL;
      op.way := trk[r].way;
      op.agent := trk[r].agent;
      op.line := trk[r].line;
    else
      op.kind := OP_FINAL;
      op.way := trk[t].way;
    end;
  end;
  op.set := set_of(op.line);
end;

function in_flight(s: set_t): boolean;
begin
  return (s1.kind != OP_NONE & s1.set = s) | (s2.kind != OP_NONE & s2.set = s)
       | (s3.kind != OP_NONE & s3.set = s);
end;

-- CLOCK

procedure clock();
var o: offer_t;
    stall: boolean;
    n2: op_t;
    n3: op_t;
    offer: op_t;
    walk_op: op_t;
    force: boolean;
    reserve: boolean;
    req_take: boolean;
    walk_take: boolean;
    fin_now: boolean;
    fin_done: boolean;
    rise: boolean;
begin
  -- S1: read and busy ways, held while S4 writes the bank
  stall := s1.kind != OP_NONE & s4.kind != OP_NONE & s4.we;
  clear_op(n2);
  if s1.kind != OP_NONE & !stall then
    assert !(s2.kind != OP_NONE & s2.set = s1.set) & !(s3.kind != OP_NONE & s3.set = s1.set)
         & !(s4.kind != OP_NONE & s4.we & s4.set = s1.set)
      "set read before an earlier update of it is written";
    n2 := s1;
    n2.data := ram[s1.set];
    for w: way_t do
      n2.busy[w] := busy_for(s1, w);
    end;
  end;

  -- S2 and S3
  n3 := s2;
  if s2.kind != OP_NONE then
    decide(n3, down_i | joined);
  end;

  -- S0: walk slot or the table's offer
  o := best_offer();
  build_offer(o, offer);
  force := joined & budget <= 0;
  reserve := joined & budget <= BUDGET_RESERVE;
  req_take := offer.kind != OP_NONE & !stall & !force & !in_flight(offer.set)
            & !(reserve & offer.set = ptr);
  walk_take := joined & !stall & !in_flight(ptr) & !req_take;

  -- S4: write back and result
  fin_done := false;
  if s4.kind != OP_NONE then
    if s4.we then
      ram[s4.set] := s4.data;
    end;
    if s4.kind = OP_WALK then
      fin_done := s4.fin;
    else
      take_result(s4);
    end;
  end;

  -- table
  if way_freed then
    for t: trk_t do
      if trk[t].st = T_FULL then
        trk[t].st := T_ACQ;
      end;
    end;
    way_freed := false;
  end;
  snoops_done();
  if req_take then
    if offer.kind = OP_REL then
      rel_q[offer.agent] := false;
      undefine rel_line[offer.agent];
    else
      trk[offer.trk].st := T_PIPE;
    end;
  end;

  -- walk
  rise := down_i & !down_q;
  fin_now := joined & !fin_pend & start = (ptr + 1) % SETS;
  clear_op(walk_op);
  if walk_take then
    walk_op.kind := OP_WALK;
    walk_op.set := ptr;
    walk_op.fin := fin_now;
    walk_op.trk := EVICTION;
    if fin_now then
      fin_pend := true;
    end;
  end;
  if !joined then
    budget := BUDGET_FULL;
  elsif walk_take then
    if budget < 0 then
      budget := budget + BUDGET_FULL;
    else
      budget := BUDGET_FULL;
    end;
  elsif budget > BUDGET_MIN then
    budget := budget - 1;
  end;
  if walk_take then
    ptr := (ptr + 1) % SETS;
  end;
  if fin_done & fin_pend then
    joined := false;
    fin_pend := false;
    -- the agent's link comes up again at once
    down_i := false;
  end;
  if rise then
    joined := true;
    fin_pend := false;
    start := ptr;
  end;
  down_q := down_i;

  -- rotation after a victim leaves S3
  if s3.kind = OP_ACQ & s3.res = R_VICTIM then
    rot := (s3.res_way + 1) % WAYS;
  end;

  -- registers
  s4 := s3;
  s3 := n3;
  s2 := n2;
  if !stall then
    if req_take then
      s1 := offer;
    else
      s1 := walk_op;
    end;
  end;
end;

-- OUTSIDE EVENTS, ONE PER CYCLE

ruleset a: agent_t; l: line_t; k: kind_t do
  rule "cycle with a request"
    trk[a].st = T_IDLE & !masked(a) & !owns[a][l]
    & (k = K_RS -> !shares[a][l])
    & (l >= 3 -> (a = 1 & k = K_GO))
  ==>
  begin
    trk[a].agent := a;
    trk[a].line := l;
    trk[a].kind := k;
    trk[a].way := WAYS;
    trk[a].view_owner := NONE;
    trk[a].owner_wait := false;
    for b: agent_t do
      trk[a].snooped[b] := false;
      trk[a].returned[b] := false;
    end;
    if active_on(l, a) then
      trk[a].st := T_QUEUED;
    else
      trk[a].st := T_ACQ;
    end;
    clock();
  end;
end;

ruleset a: agent_t; l: line_t do
  rule "cycle with a release-class message"
    owns[a][l] & !rel_q[a] & !rel_port[a]
  ==>
  begin
    owns[a][l] := false;
    shares[a][l] := false;
    rel_port[a] := true;
    rel_line[a] := l;
    rel_sent[a][l] := true;
    clock();
  end;
end;

-- A write-line waits in the port for its data or a write entry, so an
-- acquire request sent after it may reach the filter first.
ruleset a: agent_t do
  rule "cycle with a release-class message leaving the port"
    rel_port[a]
  ==>
  begin
    rel_port[a] := false;
    rel_q[a] := true;
    clock();
  end;
end;

-- A4: an owner, or an agent with a release-class message in flight, answers
-- PENDING. Every other agent answers RETURNED and drops its copy.
ruleset a: agent_t; t: trk_t do
  rule "cycle with a snoop answer"
    snp_out[a][t]
  ==>
  var l: line_t;
  begin
    snp_out[a][t] := false;
    l := trk[t].line;
    assert trk[t].st = T_SNOOP & trk[t].snooped[a] "snoop answer without its snoop";
    trk[t].snooped[a] := false;
    if owns[a][l] | rel_sent[a][l] then
      if trk[t].view_owner = a then
        trk[t].owner_wait := true;
      end;
    else
      shares[a][l] := false;
      trk[t].returned[a] := true;
      ref_drop(a, l);
    end;
    clock();
  end;
end;

ruleset t: trk_t do
  rule "cycle with an answer leaving"
    t != EVICTION & trk[t].st = T_ANSWER
  ==>
  begin
    if trk[t].kind = K_GO then
      owns[trk[t].agent][trk[t].line] := true;
      shares[trk[t].agent][trk[t].line] := false;
    else
      shares[trk[t].agent][trk[t].line] := true;
    end;
    end_tracker(t);
    clock();
  end;
end;

rule "cycle with the link-down of agent 1"
  drops_left > 0 & trk[1].st = T_IDLE
==>
begin
  drops_left := 0;
  down_i := true;
  rel_port[1] := false;
  for l: line_t do
    owns[1][l] := false;
    shares[1][l] := false;
    rel_sent[1][l] := false;
    ref_drop(1, l);
  end;
  for t: trk_t do
    if snp_out[1][t] then
      snp_out[1][t] := false;
      trk[t].snooped[1] := false;
      trk[t].returned[1] := true;
    end;
    if trk[t].st != T_IDLE & trk[t].view_owner = 1 then
      trk[t].view_owner := NONE;
      trk[t].owner_wait := false;
    end;
  end;
  clock();

  -- an SF_REL taken in this cycle comes back stale
  if rel_q[1] then
    rel_q[1] := false;
    undefine rel_line[1];
  end;
end;

rule "idle cycle"
  true
==>
begin
  clock();
end;

-- PROPERTIES

-- The filter's view of a line, masked, against the reference directory,
-- once no operation is in flight. Agents whose RETURNED is not yet written
-- by their tracker's final state are left out.
invariant "filter agrees with the reference directory"
  (s1.kind = OP_NONE & s2.kind = OP_NONE & s3.kind = OP_NONE & s4.kind = OP_NONE) ->
  forall l: line_t do
    forall b: agent_t do
      (exists t: trk_t do trk[t].st != T_IDLE & trk[t].line = l & trk[t].returned[b] end)
      | masked(b)
      | ((exists w: way_t do ram[set_of(l)][w].valid & ram[set_of(l)][w].tag = l & ram[set_of(l)][w].present[b] end) = ref[l].present[b]
         & (exists w: way_t do ram[set_of(l)][w].valid & ram[set_of(l)][w].tag = l & ram[set_of(l)][w].owner = b end) = (ref[l].owner = b))
    end
  end;

invariant "tracker's owner view agrees with the reference directory"
  forall t: trk_t do
    (trk[t].st = T_SNOOP & trk[t].view_owner != NONE) ->
      (ref[trk[t].line].owner = trk[t].view_owner | trk[t].returned[trk[t].view_owner])
  end;

invariant "a held way keeps its line until the tracker ends"
  forall t: 0..REQ_TRACKERS-1 do
    (trk[t].st != T_IDLE & trk[t].way != WAYS) ->
      (ram[set_of(trk[t].line)][trk[t].way].valid
       & ((trk[t].st = T_VICTIM & ram[set_of(trk[t].line)][trk[t].way].tag = trk[EVICTION].line)
          | ram[set_of(trk[t].line)][trk[t].way].tag = trk[t].line
          | (trk[t].st = T_VICTIM & trk[EVICTION].st = T_PIPE)))
  end;

invariant "one owner, never with sharers"
  forall l: line_t do
    forall a: agent_t do
      owns[a][l] -> forall b: agent_t do !shares[b][l] & (b != a -> !owns[b][l]) end
    end
  end;

invariant "every copy has a filter entry"
  forall l: line_t do
    forall a: agent_t do
      (owns[a][l] | shares[a][l]) ->
        exists w: way_t do ram[set_of(l)][w].valid & ram[set_of(l)][w].tag = l
                           & (ram[set_of(l)][w].present[a] | ram[set_of(l)][w].owner = a) end
    end
  end;

invariant "a set holds a line at most once"
  forall s: set_t do
    !(ram[s][0].valid & ram[s][1].valid & ram[s][0].tag = ram[s][1].tag)
  end;

-- The k-th walk slot after the join comes at most WALK_GAP * k + LATE_MOST
-- cycles after it, so a walk of every set ends within SETS * WALK_GAP +
-- LATE_MOST cycles of the join plus the pipeline.
invariant "walk slot at most LATE_MOST cycles late"
  joined -> budget >= -LATE_MOST;

liveness "every operation, request and walk ends"
  forall t: trk_t do trk[t].st = T_IDLE end
  & s1.kind = OP_NONE & s2.kind = OP_NONE & s3.kind = OP_NONE & s4.kind = OP_NONE
  & !rel_q[0] & !rel_q[1] & !rel_port[0] & !rel_port[1] & !down_i & !joined;

-- REACHED STATES

cover "release-class message applied during an eviction of its line"
  trk[EVICTION].st = T_SNOOP & trk[EVICTION].owner_wait & s4.kind = OP_REL & s4.res = R_APPLIED
  & s4.line = trk[EVICTION].line;
cover "H5 wait"
  exists t: trk_t do trk[t].st = T_WAIT end;
cover "victim chosen, request holds the way"
  exists t: trk_t do trk[t].st = T_VICTIM end;
cover "C1: lookup hits a victim way held for an eviction queued behind it"
  trk[EVICTION].st = T_QUEUED & exists t: trk_t do t != EVICTION & trk[t].st = T_SNOOP & trk[t].line = trk[EVICTION].line end;
cover "C2: release applied before the owner's PENDING arrives"
  exists t: trk_t do trk[t].st = T_SNOOP & trk[t].view_owner = NONE & exists b: agent_t do trk[t].snooped[b] & rel_sent[b][trk[t].line] = false & owns[b][trk[t].line] = false end end;
cover "table's operation on the walk's next set refused"
  joined & budget <= BUDGET_RESERVE & budget > 0
  & exists t: 0..REQ_TRACKERS-1 do trk[t].st = T_ACQ & set_of(trk[t].line) = ptr end;
cover "walk's last slot in the pipeline"
  fin_pend & s2.kind = OP_WALK;
