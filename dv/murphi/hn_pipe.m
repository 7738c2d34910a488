-- Cycle model of the home node's snoop-filter pipeline with one set of two
-- ways, three lines and two agents. Every firing of a cycle rule is one
-- clock of the filter, the trackers and the walk, with at most one outside
-- event in it: a request, a release-class message sent or leaving the agent
-- port, a snoop answer, an answer leaving, or the link-down of agent 1.
-- Agents answer snoops under A4 and release an owned line at any time. A
-- reference directory follows the outcome at message level and is compared
-- with the filter. Left out: read-once and read-unique (read-unique decides
-- like get-ownership), banks and a second set (with one set the set hold
-- covers the bank hold), memory and write entries, the overtaking of an
-- answer by a snoop, two outside events in one cycle, a request of agent 1
-- while its link goes down, and a walk period of 8 (4 here). With two agents
-- and three lines no request can find every way held, so SFR_FULL is never
-- reached.

const
  AGENTS: 2;
  NONE: 2;            -- no agent, no tracker
  WAYS: 2;
  REQ_TRACKERS: 2;    -- one per agent
  EVICTION: 2;        -- tracker number of the eviction tracker
  WALK_PERIOD: 4;
  WALK_BOUND: 10;     -- join to walk done: period, set hold, pipeline

type
  agent_t: 0..AGENTS-1;
  agent_sel_t: 0..NONE;
  line_t: 0..2;
  way_t: 0..WAYS-1;
  way_sel_t: 0..WAYS;
  trk_t: 0..REQ_TRACKERS;        -- request trackers, then the eviction tracker
  kind_t: enum { K_RS, K_GO };

  way_entry_t: record
    valid: boolean;
    tag: line_t;
    present: array [agent_t] of boolean;
    owner: agent_sel_t;
  end;

  set_t: array [way_t] of way_entry_t;

  result_t: enum { R_NONE, R_DONE, R_SNOOP, R_WAIT, R_VICTIM, R_FULL, R_APPLIED, R_STALE, R_HOLDERS };

  op_kind_t: enum { OP_NONE, OP_ACQ, OP_REL, OP_FINAL, OP_EVICT, OP_WALK };

  op_t: record
    kind: op_kind_t;
    trk: trk_t;
    agent: agent_t;
    line: line_t;
    way: way_t;
    data: set_t;       -- the set as read in S1, then as written in S3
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
  ways: set_t;
  s1: op_t;
  s2: op_t;
  s3: op_t;
  result: op_t;              -- S3 result, taken by the trackers next cycle

  trk: array [trk_t] of tracker_t;
  rel_port: array [agent_t] of boolean;      -- release-class message in the agent port
  rel_q: array [agent_t] of boolean;         -- SF_REL waiting at S0
  rel_line: array [agent_t] of line_t;
  rel_sent: array [agent_t] of array [line_t] of boolean;
  snp_out: array [agent_t] of array [trk_t] of boolean;
  owns: array [agent_t] of array [line_t] of boolean;
  shares: array [agent_t] of array [line_t] of boolean;
  ref: array [line_t] of ref_t;

  walk_count: 0..WALK_PERIOD-1;              -- cycles since the last walk slot
  down: boolean;                             -- agent 1 is masked, walk to do
  down_age: 0..WALK_BOUND;
  drops_left: 0..1;
  way_freed: boolean;                        -- a tracker holding a way ended

-- HELPERS

function masked(a: agent_t): boolean;
begin
  return down & a = 1;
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

function held(w: way_t): boolean;
begin
  for t: trk_t do
    if trk[t].st != T_IDLE & trk[t].way = w then
      return true;
    end;
  end;
  return false;
end;

-- Held by a tracker other than t and, for the eviction, its requester.
function held_by_other(w: way_t; t: trk_t): boolean;
begin
  for u: trk_t do
    if u != t & trk[u].st != T_IDLE & trk[u].way = w then
      if !(t = EVICTION & u = trk[EVICTION].requester) then
        return true;
      end;
    end;
  end;
  return false;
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

-- S2: the decision of one operation on the set as read.
procedure decide(var op: op_t; busy: array [way_t] of boolean);
var hit: way_sel_t;
    free: way_sel_t;
    idle: way_sel_t;
    o: agent_sel_t;
    any: boolean;
begin
  op.res := R_NONE;
  op.res_way := WAYS;
  op.res_owner := NONE;
  for a: agent_t do
    op.res_holders[a] := false;
  end;

  -- masked view of the set
  for w: way_t do
    if op.data[w].valid & down then
      op.data[w].present[1] := false;
      if op.data[w].owner = 1 then
        op.data[w].owner := NONE;
      end;
    end;
  end;

  hit := WAYS;
  free := WAYS;
  idle := WAYS;
  for w: way_t do
    if op.data[w].valid & op.data[w].tag = op.line then
      hit := w;
    end;
    if !op.data[w].valid & !busy[w] & free = WAYS then
      free := w;
    end;
    if op.data[w].valid & !busy[w] & idle = WAYS then
      idle := w;
    end;
  end;

  switch op.kind
  case OP_ACQ:
    if hit != WAYS then
      o := op.data[hit].owner;
      if o = op.agent then
        op.res := R_WAIT;
      else
        any := false;
        for b: agent_t do
          if b != op.agent & (o = b | (trk[op.trk].kind = K_GO & op.data[hit].present[b])) then
            op.res_holders[b] := true;
            any := true;
          end;
        end;
        op.res_way := hit;
        op.res_owner := o;
        if any then
          op.res := R_SNOOP;
        else
          op.res := R_DONE;
          if trk[op.trk].kind = K_GO then
            for b: agent_t do
              op.data[hit].present[b] := false;
            end;
            op.data[hit].owner := op.agent;
          else
            op.data[hit].present[op.agent] := true;
          end;
        end;
      end;
    elsif free != WAYS then
      op.res := R_DONE;
      op.res_way := free;
      op.data[free].valid := true;
      op.data[free].tag := op.line;
      for b: agent_t do
        op.data[free].present[b] := false;
      end;
      op.data[free].owner := NONE;
      if trk[op.trk].kind = K_GO then
        op.data[free].owner := op.agent;
      else
        op.data[free].present[op.agent] := true;
      end;
    elsif idle != WAYS then
      op.res := R_VICTIM;
      op.res_way := idle;
      op.res_victim := op.data[idle].tag;
    else
      op.res := R_FULL;
    end;

  case OP_REL:
    if hit != WAYS & op.data[hit].owner = op.agent then
      op.res := R_APPLIED;
      op.data[hit].owner := NONE;
      if !holders_left(op.data[hit]) & !busy[hit] then
        undefine op.data[hit];
        op.data[hit].valid := false;
      end;
    else
      op.res := R_STALE;
    end;

  case OP_EVICT:
    assert op.data[op.way].valid & op.data[op.way].tag = op.line "eviction reads a way that lost its victim";
    op.res := R_HOLDERS;
    op.res_way := op.way;
    op.res_owner := op.data[op.way].owner;
    for b: agent_t do
      op.res_holders[b] := op.data[op.way].present[b] | op.data[op.way].owner = b;
    end;

  case OP_FINAL:
    op.res := R_DONE;
    op.res_way := op.way;
    if op.trk = EVICTION then
      -- hand-over writes the requester's line
      op.data[op.way].valid := true;
      op.data[op.way].tag := trk[trk[op.trk].requester].line;
      for b: agent_t do
        op.data[op.way].present[b] := false;
      end;
      op.data[op.way].owner := NONE;
    end;
    for b: agent_t do
      if trk[op.trk].returned[b] then
        op.data[op.way].present[b] := false;
        if op.data[op.way].owner = b then
          op.data[op.way].owner := NONE;
        end;
      end;
    end;
    if op.trk = EVICTION then
      if trk[trk[op.trk].requester].kind = K_GO then
        op.data[op.way].owner := op.agent;
      else
        op.data[op.way].present[op.agent] := true;
      end;
    elsif trk[op.trk].kind = K_GO then
      for b: agent_t do
        op.data[op.way].present[b] := false;
      end;
      op.data[op.way].owner := op.agent;
    else
      op.data[op.way].present[op.agent] := true;
    end;
    if !holders_left(op.data[op.way]) & !busy[op.way] then
      undefine op.data[op.way];
      op.data[op.way].valid := false;
    end;

  case OP_WALK:
    for w: way_t do
      if op.data[w].valid & !holders_left(op.data[w]) & !busy[w] then
        undefine op.data[w];
        op.data[w].valid := false;
      end;
    end;
  end;

  -- the down agent is never set by an update
  for w: way_t do
    if op.data[w].valid & down then
      op.data[w].present[1] := false;
      if op.data[w].owner = 1 then
        op.data[w].owner := NONE;
      end;
    end;
  end;
end;

startstate
begin
  for w: way_t do
    undefine ways[w];
    ways[w].valid := false;
  end;
  clear_op(s1);
  clear_op(s2);
  clear_op(s3);
  clear_op(result);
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
  walk_count := 0;
  down := false;
  down_age := 0;
  drops_left := 1;
  way_freed := false;
end;

-- CLOCK

-- Trackers take last cycle's S3 result.
procedure take_result();
var t: trk_t;
    op: op_t;
    r: trk_t;
begin
  if result.kind = OP_NONE then
    return;
  end;
  op := result;
  t := op.trk;
  switch op.res
  case R_DONE:
    if op.kind = OP_ACQ then
      trk[t].way := op.res_way;
      if trk[t].kind = K_GO then
        for b: agent_t do
          ref[op.line].present[b] := false;
        end;
        ref[op.line].owner := op.agent;
      else
        ref[op.line].present[op.agent] := true;
      end;
      trk[t].st := T_ANSWER;
    elsif t = EVICTION then
      r := trk[t].requester;
      for b: agent_t do
        assert !ref[trk[t].line].present[b] & ref[trk[t].line].owner != b
          "eviction hands over a way whose line still has a holder";
      end;
      if trk[r].kind = K_GO then
        for b: agent_t do
          ref[trk[r].line].present[b] := false;
        end;
        ref[trk[r].line].owner := trk[r].agent;
      else
        ref[trk[r].line].present[trk[r].agent] := true;
      end;
      trk[r].st := T_ANSWER;
      end_tracker(t);
    else
      if trk[t].kind = K_GO then
        for b: agent_t do
          ref[op.line].present[b] := false;
        end;
        ref[op.line].owner := op.agent;
      else
        ref[op.line].present[op.agent] := true;
      end;
      trk[t].st := T_ANSWER;
    end;
  case R_NONE:
    -- walk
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
    -- a message of a down agent already in the pipeline is stale
    if !masked(op.agent) then
      error "stale release-class message from an agent that keeps A3";
    end;
  end;
  clear_op(result);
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

procedure clock();
var busy: array [way_t] of boolean;
    picked: boolean;
    forced: boolean;
    hold: boolean;
    next_s1: op_t;
begin
  assert s1.kind = OP_NONE | (s2.kind = OP_NONE & s3.kind = OP_NONE)
    "set read before an earlier update of it is written";
  hold := s1.kind != OP_NONE | s2.kind != OP_NONE | s3.kind != OP_NONE;
  take_result();

  -- FULL trackers retry once a tracker with a way ended
  if way_freed then
    for t: trk_t do
      if trk[t].st = T_FULL then
        trk[t].st := T_ACQ;
      end;
    end;
    way_freed := false;
  end;
  snoops_done();

  -- S3: write back and result
  if s3.kind != OP_NONE then
    ways := s3.data;
    if s3.kind = OP_WALK then
      down := false;
      down_age := 0;
    end;
  end;
  result := s3;

  -- S2: decide
  if s2.kind != OP_NONE then
    for w: way_t do
      if s2.kind = OP_REL | s2.kind = OP_WALK then
        busy[w] := held(w);
      else
        busy[w] := held_by_other(w, s2.trk);
      end;
    end;
    decide(s2, busy);
  end;
  s3 := s2;

  -- S1: read
  s2 := s1;
  if s1.kind != OP_NONE then
    s2.data := ways;
  end;

  -- S0: pick, held while any operation of the set is in S1 to S3
  clear_op(next_s1);
  picked := false;
  forced := down & walk_count = WALK_PERIOD - 1;
  if !hold then
    if forced then
      next_s1.kind := OP_WALK;
      picked := true;
    end;
    for a: agent_t do
      if !picked & rel_q[a] then
        next_s1.kind := OP_REL;
        next_s1.agent := a;
        next_s1.line := rel_line[a];
        next_s1.trk := 0;
        rel_q[a] := false;
        undefine rel_line[a];
        picked := true;
      end;
    end;
    for t: trk_t do
      if !picked & (trk[t].st = T_FINAL | trk[t].st = T_EVICT) then
        if trk[t].st = T_FINAL then
          next_s1.kind := OP_FINAL;
          if t = EVICTION then
            next_s1.way := trk[trk[t].requester].way;
            next_s1.agent := trk[trk[t].requester].agent;
          else
            next_s1.way := trk[t].way;
            next_s1.agent := trk[t].agent;
          end;
        else
          next_s1.kind := OP_EVICT;
          next_s1.way := trk[trk[t].requester].way;
          next_s1.agent := trk[t].agent;
        end;
        next_s1.trk := t;
        next_s1.line := trk[t].line;
        trk[t].st := T_PIPE;
        picked := true;
      end;
    end;
    for t: trk_t do
      if !picked & t != EVICTION & trk[t].st = T_ACQ then
        next_s1.kind := OP_ACQ;
        next_s1.trk := t;
        next_s1.agent := trk[t].agent;
        next_s1.line := trk[t].line;
        trk[t].st := T_PIPE;
        picked := true;
      end;
    end;
    if !picked & down then
      next_s1.kind := OP_WALK;
      picked := true;
    end;
  end;
  if next_s1.kind = OP_WALK then
    next_s1.trk := 0;
    next_s1.agent := 1;
    next_s1.line := 0;
    walk_count := 0;
  elsif down then
    if walk_count < WALK_PERIOD - 1 then
      walk_count := walk_count + 1;
    end;
  end;
  s1 := next_s1;

  if down then
    assert down_age < WALK_BOUND "walk ends after its bound";
    down_age := down_age + 1;
  end;
end;

-- OUTSIDE EVENTS, ONE PER CYCLE

ruleset a: agent_t; l: line_t; k: kind_t do
  rule "cycle with a request"
    trk[a].st = T_IDLE & !(down & a = 1) & !owns[a][l]
    & (k = K_RS -> !shares[a][l])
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
  down := true;
  down_age := 0;
  walk_count := 0;
  rel_q[1] := false;
  rel_port[1] := false;
  undefine rel_line[1];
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
  (s1.kind = OP_NONE & s2.kind = OP_NONE & s3.kind = OP_NONE & result.kind = OP_NONE) ->
  forall l: line_t do
    forall b: agent_t do
      (exists t: trk_t do trk[t].st != T_IDLE & trk[t].line = l & trk[t].returned[b] end)
      | masked(b)
      | ((exists w: way_t do ways[w].valid & ways[w].tag = l & ways[w].present[b] end) = ref[l].present[b]
         & (exists w: way_t do ways[w].valid & ways[w].tag = l & ways[w].owner = b end) = (ref[l].owner = b))
    end
  end;

invariant "tracker's owner view agrees with the reference directory"
  forall t: trk_t do
    (trk[t].st = T_SNOOP & trk[t].view_owner != NONE) ->
      (ref[trk[t].line].owner = trk[t].view_owner | trk[t].returned[trk[t].view_owner])
  end;

invariant "a held way keeps its line until the tracker ends"
  forall t: trk_t do
    (t != EVICTION & trk[t].st != T_IDLE & trk[t].way != WAYS) ->
      (ways[trk[t].way].valid
       & ((trk[t].st = T_VICTIM & ways[trk[t].way].tag = trk[EVICTION].line)
          | ways[trk[t].way].tag = trk[t].line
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
        exists w: way_t do ways[w].valid & ways[w].tag = l & (ways[w].present[a] | ways[w].owner = a) end
    end
  end;

liveness "every operation and request ends"
  forall t: trk_t do trk[t].st = T_IDLE end
  & s1.kind = OP_NONE & s2.kind = OP_NONE & s3.kind = OP_NONE
  & !rel_q[0] & !rel_q[1] & !rel_port[0] & !rel_port[1] & !down;

cover "release-class message applied during an eviction of its line"
  trk[EVICTION].st = T_SNOOP & trk[EVICTION].owner_wait & result.kind = OP_REL & result.res = R_APPLIED;
cover "H5 wait"
  exists t: trk_t do trk[t].st = T_WAIT end;
cover "victim chosen, request holds the way"
  exists t: trk_t do trk[t].st = T_VICTIM end;
cover "walk forced while the filter is busy"
  down & walk_count = WALK_PERIOD - 1 & (s1.kind != OP_NONE | s2.kind != OP_NONE);
cover "release applied before the owner's PENDING arrives"
  exists t: trk_t do trk[t].st = T_SNOOP & trk[t].view_owner = NONE & exists b: agent_t do trk[t].snooped[b] & rel_sent[b][trk[t].line] = false & owns[b][trk[t].line] = false end end;
cover "lookup hits a victim way held for an eviction queued behind it"
  trk[EVICTION].st = T_QUEUED & exists t: trk_t do t != EVICTION & trk[t].st = T_SNOOP & trk[t].line = trk[EVICTION].line end;
