-- Message model of the home node: two CPU agents and one bridge-like agent
-- on two lines that share one set of one way, so every allocation of a new
-- line evicts, and one lock. The victim is the way when no request holds it,
-- and its eviction runs after the requests of its line admitted before it. Agent 2 is the bridge-like agent. It sends
-- get-ownership only and gives every grant up at once with an ordered
-- write-line, or a release when its write-acks are all outstanding. One
-- link-down of CPU 0 or of agent 2 may happen at any time (CPU 1 is the twin
-- of CPU 0 less read-unique). Each agent has at most one acquire request and
-- one lock request outstanding, and an acquire request is admitted in the
-- step that sends it. A snoop is answered in the step the
-- agent takes it, and the answer is applied at once. Home work that an event
-- makes ready (a lookup of an idle line, the final state after the last
-- answer, the hand-over, an unblocked memory read) is done in that event's
-- step. The coherent traffic and the lock unit share nothing but the
-- link-down, so they run from two start states instead of as a product.
-- Left out: read-once, read-unique of CPU 1, tracker and credit limits,
-- byte masks, error answers to requests, memory errors, the home's own
-- reset, the bring-up after the link-down (the agent stays down once it is
-- ready to come up), the walk's timing (one step for the one set), more
-- than one write entry and more than one new data value (later write-lines
-- carry the current value), a CPU's write-line with a data parity error
-- (H10 is taken by agent 2 only, cut to fit the time limit with the revised
-- victim rule), and the order of a grant and a write-ack on the shared RSP channel (taken
-- as free).

const
  AGENTS: 3;
  BRIDGE: 2;
  NONE: 3;            -- no agent
  EVICTION: 3;        -- the eviction tracker's place in a chain
  WRITES: 1;          -- new data values over both lines
  WRITE_ENTRIES: 1;
  CHAIN: 4;
  LOCK_NODES: 4;
  REL_QUEUE: 2;
  SNP_QUEUE: 2;
  LOCK_QUEUE: 2;
  LINK_DROPS: 1;
  BAD_WRITES: 1;      -- write-lines with a data parity error (H10)
  STRAY_UNLOCKS: 1;

type
  agent_t: 0..AGENTS-1;
  agent_sel_t: 0..NONE;
  line_t: scalarset(2);
  value_t: 0..WRITES;

  -- AGENT SIDE
  cache_t: enum { C_I, C_S, C_O };
  kind_t: enum { K_NONE, K_RS, K_RU, K_GO };

  copy_t: record
    st: cache_t;
    val: value_t;
    must_end: boolean;  -- owned, and a release-class message must follow
  end;

  rel_kind_t: enum { WRITE_LINE, RELEASE };

  rel_msg_t: record
    kind: rel_kind_t;
    line: line_t;
    val: value_t;
  end;

  answer_kind_t: enum { A_NONE, A_DATA, A_GRANT };

  answer_t: record
    kind: answer_kind_t;
    line: line_t;
    val: value_t;
  end;

  lock_msg_t: enum { LOCK, UNLOCK };
  part_t: enum { COHERENCE, LOCKS };

  -- HOME SIDE
  entry_t: record
    valid: boolean;
    tag: line_t;
    present: array [agent_t] of boolean;
    owner: agent_sel_t;
  end;

  phase_t: enum {
    T_IDLE,
    T_QUEUED,   -- behind an earlier transaction of its line
    T_LOOKUP,   -- active, filter lookup to do
    T_H5,       -- waits for its own release-class message
    T_EVICT,    -- way held, waits for the eviction's hand-over
    T_SNOOP,
    T_MEM       -- final state written, memory read to do
  };

  tracker_t: record
    phase: phase_t;
    line: line_t;
    kind: kind_t;
    ended: boolean;          -- requester's link went down
    snooped: array [agent_t] of boolean;
    owner_wait: agent_sel_t;
  end;

  eviction_t: record
    valid: boolean;
    queued: boolean;         -- behind a request of the victim's line
    line: line_t;            -- victim
    requester: agent_t;
    snooped: array [agent_t] of boolean;
    owner_wait: agent_sel_t;
  end;

  write_entry_t: record
    agent: agent_t;
    line: line_t;
    val: value_t;
    skip: boolean;
    drop_ack: boolean;
  end;

var
  part: part_t;

  -- agents
  copy: array [agent_t] of array [line_t] of copy_t;
  req_kind: array [agent_t] of kind_t;        -- outstanding acquire request
  req_line: array [agent_t] of line_t;
  req_snooped: array [agent_t] of boolean;
  had_copy: array [agent_t] of boolean;       -- get-ownership of a shared copy
  lock_holds: array [agent_t] of boolean;
  lock_waits: array [agent_t] of boolean;
  acks_due: array [agent_t] of array [0..1] of line_t;
  acks_due_count: array [agent_t] of 0..2;

  -- channels
  rel: array [agent_t] of array [0..REL_QUEUE-1] of rel_msg_t;
  rel_count: array [agent_t] of 0..REL_QUEUE;
  lock_in: array [agent_t] of array [0..LOCK_QUEUE-1] of lock_msg_t;
  lock_in_count: array [agent_t] of 0..LOCK_QUEUE;
  snp: array [agent_t] of array [0..SNP_QUEUE-1] of line_t;
  snp_count: array [agent_t] of 0..SNP_QUEUE;
  answer: array [agent_t] of answer_t;
  lock_grant: array [agent_t] of boolean;

  -- home
  entry: entry_t;
  trk: array [agent_t] of tracker_t;
  chain: array [line_t] of array [0..CHAIN-1] of 0..EVICTION;
  chain_count: array [line_t] of 0..CHAIN;
  evict: eviction_t;
  wq: array [0..WRITE_ENTRIES-1] of write_entry_t;
  wq_count: 0..WRITE_ENTRIES;
  mem: array [line_t] of value_t;
  refusal: array [agent_t] of boolean;
  lock_queue: array [0..LOCK_NODES-1] of agent_t;
  lock_count: 0..LOCK_NODES;
  link_up: array [agent_t] of boolean;
  walking: array [agent_t] of boolean;        -- link down, walk not done

  -- ghosts and budgets
  home_val: array [line_t] of value_t;         -- last value written at the home
  writes_left: 0..WRITES;
  drops_left: 0..LINK_DROPS;
  bad_left: 0..BAD_WRITES;
  stray_left: 0..STRAY_UNLOCKS;
  ordered_failed: boolean;                     -- an ordered write-line of agent 2 ended unwritten

-- HELPERS

function masked(a: agent_t): boolean;
begin
  return walking[a];
end;

function hit(l: line_t): boolean;
begin
  return entry.valid & entry.tag = l;
end;

-- Owner of line l as a lookup sees it.
function owner_of(l: line_t): agent_sel_t;
begin
  if hit(l) & entry.owner != NONE then
    if !masked(entry.owner) then
      return entry.owner;
    end;
  end;
  return NONE;
end;

function holders_left(): boolean;
begin
  if entry.owner != NONE then
    return true;
  end;
  for a: agent_t do
    if entry.present[a] then
      return true;
    end;
  end;
  return false;
end;

function busy_line(l: line_t): boolean;
begin
  return chain_count[l] > 0;
end;

function write_pending(l: line_t): boolean;
begin
  for i: 0..WRITE_ENTRIES-1 do
    if i < wq_count then
      if wq[i].line = l & !wq[i].skip then
        return true;
      end;
    end;
  end;
  return false;
end;

function rel_in_flight(a: agent_t; l: line_t): boolean;
begin
  for i: 0..REL_QUEUE-1 do
    if i < rel_count[a] then
      if rel[a][i].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function waits_done(snooped: array [agent_t] of boolean; owner_wait: agent_sel_t; l: line_t): boolean;
begin
  for a: agent_t do
    if snooped[a] then
      return false;
    end;
  end;
  if owner_wait != NONE then
    return owner_of(l) != owner_wait;
  end;
  return true;
end;

procedure free_entry();
begin
  undefine entry;
  entry.valid := false;
  entry.owner := NONE;
end;

-- A victim way stays reserved for its eviction's requester.
procedure free_if_empty(l: line_t);
begin
  if hit(l) & !holders_left() & !(evict.valid & evict.line = l) then
    free_entry();
  end;
end;

procedure clear_tracker(a: agent_t);
begin
  undefine trk[a];
  trk[a].phase := T_IDLE;
end;

procedure send_snoop(a: agent_t; l: line_t);
begin
  assert snp_count[a] < SNP_QUEUE "SNP queue overflow";
  snp[a][snp_count[a]] := l;
  snp_count[a] := snp_count[a] + 1;
end;

procedure push_rel(a: agent_t; kind: rel_kind_t; l: line_t; v: value_t);
begin
  assert rel_count[a] < REL_QUEUE "release-class queue overflow";
  rel[a][rel_count[a]].kind := kind;
  rel[a][rel_count[a]].line := l;
  if kind = WRITE_LINE then
    rel[a][rel_count[a]].val := v;
    assert acks_due_count[a] < 2 "more write-lines outstanding than lines";
    acks_due[a][acks_due_count[a]] := l;
    acks_due_count[a] := acks_due_count[a] + 1;
  end;
  rel_count[a] := rel_count[a] + 1;
end;

procedure pop_rel(a: agent_t);
begin
  if rel_count[a] = 2 then
    rel[a][0] := rel[a][1];
  end;
  undefine rel[a][rel_count[a] - 1];
  rel_count[a] := rel_count[a] - 1;
end;

procedure pop_snp(a: agent_t);
begin
  if snp_count[a] = 2 then
    snp[a][0] := snp[a][1];
  end;
  undefine snp[a][snp_count[a] - 1];
  snp_count[a] := snp_count[a] - 1;
end;

procedure send_answer(a: agent_t; kind: answer_kind_t; l: line_t; v: value_t);
begin
  if answer[a].kind != A_NONE then
    error "second answer in flight to one agent";
  end;
  answer[a].kind := kind;
  answer[a].line := l;
  if kind = A_DATA then
    answer[a].val := v;
  end;
end;

procedure send_lock_grant(a: agent_t);
begin
  if lock_grant[a] then
    error "second lock-grant in flight to one agent";
  end;
  lock_grant[a] := true;
end;

procedure pop_lock_queue();
begin
  for i: 0..LOCK_NODES-2 do
    if i + 1 < lock_count then
      lock_queue[i] := lock_queue[i + 1];
    end;
  end;
  undefine lock_queue[lock_count - 1];
  lock_count := lock_count - 1;
end;

-- The eviction reads the victim's holders as they stand once it runs.
procedure start_eviction();
begin
  assert evict.valid & evict.queued "eviction started twice";
  assert hit(evict.line) "victim way lost before its eviction runs";
  evict.queued := false;
  for b: agent_t do
    evict.snooped[b] := false;
    if !masked(b) & (entry.present[b] | entry.owner = b) then
      evict.snooped[b] := true;
      send_snoop(b, evict.line);
    end;
  end;
end;

-- The next transaction of the line becomes active.
procedure end_transaction(l: line_t);
var next: 0..EVICTION;
begin
  assert chain_count[l] > 0 "transaction ends on an empty chain";
  for i: 0..CHAIN-2 do
    if i + 1 < chain_count[l] then
      chain[l][i] := chain[l][i + 1];
    end;
  end;
  undefine chain[l][chain_count[l] - 1];
  chain_count[l] := chain_count[l] - 1;
  if chain_count[l] > 0 then
    next := chain[l][0];
    if next = EVICTION then
      start_eviction();
      return;
    end;
    if trk[next].phase != T_QUEUED then
      error "chain names a tracker that is not queued";
    end;
    trk[next].phase := T_LOOKUP;
  end;
end;

-- Outcome of request kind k of agent a written into a hit or handed-over
-- way. A request that has ended records nobody.
procedure record_outcome(a: agent_t; k: kind_t; ended: boolean);
begin
  switch k
  case K_RS:
    entry.owner := NONE;
    if !ended & !masked(a) then
      entry.present[a] := true;
    end;
  case K_RU, K_GO:
    for b: agent_t do
      entry.present[b] := false;
    end;
    entry.owner := NONE;
    if !ended & !masked(a) then
      entry.owner := a;
    end;
  end;
end;

procedure reset_agent(a: agent_t);
begin
  for l: line_t do
    undefine copy[a][l];
    copy[a][l].st := C_I;
    copy[a][l].must_end := false;
  end;
  req_kind[a] := K_NONE;
  undefine req_line[a];
  req_snooped[a] := false;
  had_copy[a] := false;
  lock_holds[a] := false;
  lock_waits[a] := false;
  undefine acks_due[a];
  acks_due_count[a] := 0;
end;

-- A CPU releases only a clean copy, and a copy it lost to a snoop is either
-- released or written in full.
function may_end(a: agent_t; l: line_t; kind: rel_kind_t): boolean;
begin
  if kind = WRITE_LINE & acks_due_count[a] = 2 then
    return false;
  end;
  if a = BRIDGE then
    return kind = WRITE_LINE;
  end;
  if isundefined(copy[a][l].val) then
    return kind = RELEASE | writes_left > 0;
  end;
  return kind = WRITE_LINE | copy[a][l].val = home_val[l];
end;

-- The write-ack reaches its agent in the step memory answers.
procedure take_write_ack(a: agent_t; l: line_t; err: boolean);
begin
  if acks_due_count[a] = 0 then
    error "write-ack without a write-line";
  end;
  if acks_due[a][0] != l then
    error "write-acks out of application order";
  end;
  if a != BRIDGE then
    assert !err "CPU write-line acknowledged with error";
  end;
  if acks_due_count[a] = 2 then
    acks_due[a][0] := acks_due[a][1];
  end;
  undefine acks_due[a][acks_due_count[a] - 1];
  acks_due_count[a] := acks_due_count[a] - 1;
end;

procedure new_value(l: line_t; var v: value_t);
begin
  writes_left := writes_left - 1;
  v := WRITES - writes_left;
end;

-- A request holds the way from its lookup's hit or its victim until it ends.
function way_held(): boolean;
begin
  for a: agent_t do
    if trk[a].phase = T_EVICT then
      return true;
    end;
    if (trk[a].phase = T_SNOOP | trk[a].phase = T_MEM) & hit(trk[a].line) then
      return true;
    end;
  end;
  return false;
end;

function lookup_ready(a: agent_t): boolean;
begin
  if trk[a].ended | hit(trk[a].line) | !entry.valid then
    return true;
  end;
  return !way_held() & !evict.valid;
end;

procedure read_memory(a: agent_t);
var l: line_t;
begin
  l := trk[a].line;
  if !trk[a].ended then
    assert mem[l] = home_val[l] "memory read misses a write applied before it";
    send_answer(a, A_DATA, l, mem[l]);
  end;
  clear_tracker(a);
  free_if_empty(l);
  end_transaction(l);
end;

-- A read goes to memory at once unless a write of its line is pending.
procedure after_final(a: agent_t);
var l: line_t;
begin
  l := trk[a].line;
  if trk[a].kind = K_GO then
    if !trk[a].ended then
      send_answer(a, A_GRANT, l, 0);
    end;
    clear_tracker(a);
    free_if_empty(l);
    end_transaction(l);
  elsif write_pending(l) then
    trk[a].phase := T_MEM;
  else
    read_memory(a);
  end;
end;

procedure lookup(a: agent_t);
var l: line_t;
    k: kind_t;
    o: agent_sel_t;
    snoops: boolean;
begin
  l := trk[a].line;
  k := trk[a].kind;
  o := owner_of(l);

  if trk[a].ended then
    clear_tracker(a);
    free_if_empty(l);
    end_transaction(l);
  elsif hit(l) then
    if o = a then
      trk[a].phase := T_H5;
    else
      snoops := false;
      for b: agent_t do
        if b != a & !masked(b) then
          if o = b | ((k = K_RU | k = K_GO) & entry.present[b]) then
            trk[a].snooped[b] := true;
            send_snoop(b, l);
            snoops := true;
          end;
        end;
      end;
      if snoops then
        trk[a].phase := T_SNOOP;
      else
        record_outcome(a, k, false);
        after_final(a);
      end;
    end;
  elsif !entry.valid then
    entry.valid := true;
    entry.tag := l;
    for b: agent_t do
      entry.present[b] := false;
    end;
    entry.owner := NONE;
    record_outcome(a, k, false);
    after_final(a);
  else
    -- victim: the one way, held by no request
    evict.valid := true;
    evict.queued := true;
    evict.line := entry.tag;
    evict.requester := a;
    evict.owner_wait := NONE;
    for b: agent_t do
      evict.snooped[b] := false;
    end;
    trk[a].phase := T_EVICT;

    -- runs after every request of the victim's line already admitted
    assert chain_count[entry.tag] < CHAIN "chain overflow";
    chain[entry.tag][chain_count[entry.tag]] := EVICTION;
    chain_count[entry.tag] := chain_count[entry.tag] + 1;
    if chain_count[entry.tag] = 1 then
      start_eviction();
    end;
  end;
end;

procedure hand_over();
var r: agent_t;
    v: line_t;
begin
  r := evict.requester;
  v := evict.line;
  assert hit(v) "victim way taken during its eviction";
  for b: agent_t do
    assert !(entry.present[b] | entry.owner = b) | masked(b) "victim still has a holder at hand-over";
  end;
  if trk[r].phase != T_EVICT then
    error "hand-over to a request that does not wait for it";
  end;
  entry.tag := trk[r].line;
  for b: agent_t do
    entry.present[b] := false;
  end;
  entry.owner := NONE;
  record_outcome(r, trk[r].kind, trk[r].ended);
  undefine evict;
  evict.valid := false;
  end_transaction(v);
  after_final(r);
end;

-- Work that a wake, a snoop answer or a memory answer makes ready is done in
-- the same step: the H5 re-lookup, the final state after the last snoop,
-- the eviction's hand-over and a memory read no longer held by a write.
procedure eviction_ready();
begin
  if evict.valid & !evict.queued then
    if waits_done(evict.snooped, evict.owner_wait, evict.line) then
      hand_over();
    end;
  end;
end;

-- A request that ends in the loop may start a queued eviction, so the
-- eviction is looked at again after it.
procedure settle();
begin
  eviction_ready();
  for a: agent_t do
    if trk[a].phase = T_H5 then
      if owner_of(trk[a].line) != a | trk[a].ended then
        trk[a].phase := T_LOOKUP;
        if lookup_ready(a) then
          lookup(a);
        end;
      end;
    end;
    if trk[a].phase = T_SNOOP then
      if waits_done(trk[a].snooped, trk[a].owner_wait, trk[a].line) then
        assert owner_of(trk[a].line) = NONE | owner_of(trk[a].line) = a
          "final state written over another owner";
        record_outcome(a, trk[a].kind, trk[a].ended);
        trk[a].owner_wait := NONE;
        after_final(a);
      end;
    end;
    if trk[a].phase = T_MEM then
      if !write_pending(trk[a].line) then
        read_memory(a);
      end;
    end;
  end;
  eviction_ready();
end;

ruleset p: part_t do
startstate
begin
  part := p;
  for a: agent_t do
    reset_agent(a);
    undefine rel[a];
    rel_count[a] := 0;
    undefine lock_in[a];
    lock_in_count[a] := 0;
    undefine snp[a];
    snp_count[a] := 0;
    undefine answer[a];
    answer[a].kind := A_NONE;
    lock_grant[a] := false;
    clear_tracker(a);
    refusal[a] := false;
    link_up[a] := true;
    walking[a] := false;
  end;
  free_entry();
  for l: line_t do
    undefine chain[l];
    chain_count[l] := 0;
    mem[l] := 0;
    home_val[l] := 0;
  end;
  undefine evict;
  evict.valid := false;
  undefine wq;
  wq_count := 0;
  undefine lock_queue;
  lock_count := 0;
  writes_left := WRITES;
  drops_left := LINK_DROPS;
  bad_left := BAD_WRITES;
  stray_left := STRAY_UNLOCKS;
  ordered_failed := false;
end;
end;

-- AGENTS: REQUESTS

ruleset a: agent_t; l: line_t; k: kind_t do
  rule "agent sends an acquire request"
    part = COHERENCE & link_up[a] & req_kind[a] = K_NONE & k != K_NONE
    & !copy[a][l].must_end
    & (a = BRIDGE -> (k = K_GO & copy[a][l].st = C_I))
    & (a != BRIDGE -> ((a = 1 -> k != K_RU)
                       & (k = K_GO -> copy[a][l].st = C_S)
                       & (k != K_GO -> copy[a][l].st = C_I)))
  ==>
  begin
    req_kind[a] := k;
    req_line[a] := l;
    req_snooped[a] := false;
    had_copy[a] := copy[a][l].st = C_S;
    trk[a].line := l;
    trk[a].kind := k;
    trk[a].ended := false;
    for b: agent_t do
      trk[a].snooped[b] := false;
    end;
    trk[a].owner_wait := NONE;
    assert chain_count[l] < CHAIN "chain overflow";
    chain[l][chain_count[l]] := a;
    chain_count[l] := chain_count[l] + 1;
    if chain_count[l] = 1 then
      trk[a].phase := T_LOOKUP;
      if lookup_ready(a) then
        lookup(a);
      end;
    else
      trk[a].phase := T_QUEUED;
    end;
    settle();
  end;
end;

ruleset a: agent_t; l: line_t do
  rule "CPU writes its owned copy"
    link_up[a] & a != BRIDGE & copy[a][l].st = C_O & !copy[a][l].must_end
    & writes_left > 0
  ==>
  var v: value_t;
  begin
    new_value(l, v);
    copy[a][l].val := v;
  end;

  rule "CPU drops a shared copy"
    link_up[a] & a != BRIDGE & copy[a][l].st = C_S
    & !(req_kind[a] = K_GO & req_line[a] = l)
  ==>
  begin
    undefine copy[a][l];
    copy[a][l].st := C_I;
    copy[a][l].must_end := false;
  end;
end;

-- A CPU writes back a dirty line and may release a clean one. The bridge-like
-- agent writes a new value whenever one is left, else releases.
ruleset a: agent_t; l: line_t; kind: rel_kind_t do
  rule "owner ends its ownership"
    link_up[a] & copy[a][l].st = C_O & may_end(a, l, kind)
  ==>
  var v: value_t;
  begin
    if kind = WRITE_LINE then
      if a = BRIDGE | isundefined(copy[a][l].val) then
        new_value(l, v);
      else
        v := copy[a][l].val;
      end;
      push_rel(a, WRITE_LINE, l, v);
    else
      push_rel(a, RELEASE, l, 0);
    end;
    undefine copy[a][l];
    copy[a][l].st := C_I;
    copy[a][l].must_end := false;
  end;
end;

-- AGENTS: ANSWERS

ruleset a: agent_t do
  rule "agent takes data or grant"
    answer[a].kind != A_NONE
  ==>
  var l: line_t;
      k: kind_t;
      v: value_t;
  begin
    l := answer[a].line;
    k := req_kind[a];
    if k = K_NONE | req_line[a] != l then
      error "data or grant without a request";
    end;
    if (answer[a].kind = A_GRANT) != (k = K_GO) then
      error "answer of the wrong kind";
    end;
    if !req_snooped[a] & (k = K_RS | k = K_RU) then
      assert answer[a].val = home_val[l] "read returns a value other than the last one written";
    end;
    switch k
    case K_RS:
      if !req_snooped[a] then
        copy[a][l].st := C_S;
        copy[a][l].val := answer[a].val;
      end;
    case K_RU:
      copy[a][l].st := C_O;
      copy[a][l].val := answer[a].val;
      copy[a][l].must_end := req_snooped[a] | a = BRIDGE;
    case K_GO:
      if a = BRIDGE then
        if !may_end(a, l, WRITE_LINE) then
          push_rel(a, RELEASE, l, 0);
        elsif writes_left > 0 then
          new_value(l, v);
          push_rel(a, WRITE_LINE, l, v);
        else
          push_rel(a, WRITE_LINE, l, home_val[l]);
        end;
      else
        copy[a][l].st := C_O;
        if req_snooped[a] | !had_copy[a] then
          undefine copy[a][l].val;
        end;
        copy[a][l].must_end := req_snooped[a];
      end;
    end;
    req_kind[a] := K_NONE;
    undefine req_line[a];
    req_snooped[a] := false;
    had_copy[a] := false;
    undefine answer[a];
    answer[a].kind := A_NONE;
  end;
end;

-- AGENTS: SNOOPS

-- The agent answers under A1 to A4, and the home applies the answer in the
-- same step. An agent with a read-shared outstanding answers PENDING, which
-- the home takes as from a non-owner.
ruleset a: agent_t do
  rule "agent answers a snoop"
    snp_count[a] > 0
  ==>
  var l: line_t;
      outstanding: boolean;
      is_pending: boolean;
  begin
    l := snp[a][0];
    pop_snp(a);
    outstanding := req_kind[a] != K_NONE & req_line[a] = l;
    if outstanding then
      req_snooped[a] := true;
    end;

    if copy[a][l].st = C_O then
      is_pending := true;
      copy[a][l].must_end := true;
    elsif outstanding & (req_kind[a] = K_RU | req_kind[a] = K_GO) then
      is_pending := true;
      if copy[a][l].st = C_S then
        undefine copy[a][l];
        copy[a][l].st := C_I;
        copy[a][l].must_end := false;
      end;
    elsif rel_in_flight(a, l) then
      is_pending := true;
    else
      is_pending := outstanding;
      undefine copy[a][l];
      copy[a][l].st := C_I;
      copy[a][l].must_end := false;
    end;

    -- home applies the answer
    if evict.valid & evict.line = l & evict.snooped[a] then
      evict.snooped[a] := false;
      entry.present[a] := false;
      if is_pending then
        if owner_of(l) = a then
          evict.owner_wait := a;
        end;
      elsif entry.owner = a then
        entry.owner := NONE;
      end;
    else
      if chain_count[l] = 0 then
        error "snoop answer with no transaction on the line";
      end;
      if chain[l][0] = EVICTION then
        error "snoop answer for an eviction that did not snoop this agent";
      end;
      if trk[chain[l][0]].phase != T_SNOOP | !trk[chain[l][0]].snooped[a] then
        error "snoop answer for a snoop not outstanding at this agent";
      end;
      trk[chain[l][0]].snooped[a] := false;
      if hit(l) then
        entry.present[a] := false;
        if is_pending then
          if owner_of(l) = a then
            trk[chain[l][0]].owner_wait := a;
          end;
        elsif entry.owner = a then
          entry.owner := NONE;
        end;
      end;
    end;
    settle();
  end;
end;

-- AGENTS: LOCKS

ruleset a: agent_t do
  rule "agent sends lock"
    part = LOCKS & link_up[a] & !lock_waits[a] & lock_in_count[a] < LOCK_QUEUE
  ==>
  begin
    lock_waits[a] := true;
    lock_in[a][lock_in_count[a]] := LOCK;
    lock_in_count[a] := lock_in_count[a] + 1;
  end;

  rule "holder sends unlock"
    link_up[a] & lock_holds[a] & lock_in_count[a] < LOCK_QUEUE
  ==>
  begin
    lock_holds[a] := false;
    lock_in[a][lock_in_count[a]] := UNLOCK;
    lock_in_count[a] := lock_in_count[a] + 1;
  end;

  rule "agent sends an unlock it does not hold"
    part = LOCKS & link_up[a] & !lock_holds[a] & !lock_waits[a] & stray_left > 0
    & lock_in_count[a] < LOCK_QUEUE
  ==>
  begin
    stray_left := stray_left - 1;
    lock_in[a][lock_in_count[a]] := UNLOCK;
    lock_in_count[a] := lock_in_count[a] + 1;
  end;

  rule "agent takes lock-grant"
    lock_grant[a]
  ==>
  begin
    lock_grant[a] := false;
    if !lock_waits[a] then
      error "lock-grant without a lock request";
    end;
    lock_waits[a] := false;
    lock_holds[a] := true;
  end;
end;

-- HOME: ACQUIRE-CLASS REQUESTS

ruleset a: agent_t do
  rule "home looks up the filter"
    trk[a].phase = T_LOOKUP & lookup_ready(a)
  ==>
  begin
    lookup(a);
    settle();
  end;
end;

-- HOME: RELEASE-CLASS MESSAGES

ruleset a: agent_t; bad: boolean do
  rule "home applies a release-class message"
    rel_count[a] > 0
    & (rel[a][0].kind = WRITE_LINE -> wq_count < WRITE_ENTRIES)
    & (bad -> (a = BRIDGE & rel[a][0].kind = WRITE_LINE & bad_left > 0))
  ==>
  var m: rel_msg_t;
      skip: boolean;
  begin
    m := rel[a][0];
    pop_rel(a);
    if !hit(m.line) | entry.owner != a then
      error "stale release-class message from an agent that keeps A3";
    end;
    entry.owner := NONE;
    if !busy_line(m.line) then
      free_if_empty(m.line);
    end;

    if m.kind = WRITE_LINE then
      if bad then
        bad_left := bad_left - 1;
      end;
      skip := bad | (a = BRIDGE & refusal[a]);
      if a = BRIDGE & skip then
        refusal[a] := true;
        ordered_failed := true;
      end;
      if !skip then
        if a = BRIDGE & ordered_failed then
          error "ordered write-line written after an earlier one failed";
        end;
        home_val[m.line] := m.val;
      end;
      wq[wq_count].agent := a;
      wq[wq_count].line := m.line;
      wq[wq_count].val := m.val;
      wq[wq_count].skip := skip;
      wq[wq_count].drop_ack := false;
      wq_count := wq_count + 1;
    end;
    settle();
  end;
end;

-- Memory answers writes in issue order on one ID.
rule "memory answers the oldest write"
  wq_count > 0
==>
var w: write_entry_t;
    i: 0..WRITE_ENTRIES;
begin
  w := wq[0];
  i := 0;
  while i + 1 < wq_count do
    wq[i] := wq[i + 1];
    i := i + 1;
  end;
  undefine wq[wq_count - 1];
  wq_count := wq_count - 1;
  if !w.skip then
    mem[w.line] := w.val;
  end;
  if !w.drop_ack then
    take_write_ack(w.agent, w.line, w.skip);
  end;
  settle();
end;

-- HOME: LOCK UNIT

ruleset a: agent_t do
  rule "lock unit takes a lock message"
    lock_in_count[a] > 0
  ==>
  var m: lock_msg_t;
  begin
    m := lock_in[a][0];
    if lock_in_count[a] = 2 then
      lock_in[a][0] := lock_in[a][1];
    end;
    undefine lock_in[a][lock_in_count[a] - 1];
    lock_in_count[a] := lock_in_count[a] - 1;

    if m = LOCK then
      for i: 1..LOCK_NODES-1 do
        if i < lock_count then
          if lock_queue[i] = a then
            error "second waiting node of one agent";
          end;
        end;
      end;
      assert lock_count < LOCK_NODES "lock queue overflow";
      lock_queue[lock_count] := a;
      lock_count := lock_count + 1;
      if lock_count = 1 then
        send_lock_grant(a);
      end;
    elsif lock_count > 0 & lock_queue[0] = a then
      pop_lock_queue();
      if lock_count > 0 then
        send_lock_grant(lock_queue[0]);
      end;
    end;
  end;
end;

-- LINK-DOWN

-- Steps 1, 2, 3 and 5 of H8 in one step. In-flight traffic both ways is
-- lost and the agent starts again with nothing.
ruleset x: agent_t do
  rule "link goes down"
    x != 1 & link_up[x] & drops_left > 0
  ==>
  var was_holder: boolean;
      i: 0..LOCK_NODES;
      l: line_t;
  begin
    drops_left := drops_left - 1;
    link_up[x] := false;
    walking[x] := true;
    reset_agent(x);
    undefine rel[x];
    rel_count[x] := 0;
    undefine lock_in[x];
    lock_in_count[x] := 0;
    undefine snp[x];
    snp_count[x] := 0;
    undefine answer[x];
    answer[x].kind := A_NONE;
    lock_grant[x] := false;
    refusal[x] := false;
    if x = BRIDGE then
      ordered_failed := false;
    end;

    -- snoops outstanding at x count as RETURNED
    for a: agent_t do
      if trk[a].phase = T_SNOOP & trk[a].snooped[x] then
        trk[a].snooped[x] := false;
      end;
    end;
    if evict.valid then
      if evict.snooped[x] then
        evict.snooped[x] := false;
      end;
    end;

    -- x's requests end without an answer
    if trk[x].phase != T_IDLE then
      trk[x].ended := true;
      if trk[x].phase = T_MEM then
        l := trk[x].line;
        clear_tracker(x);
        free_if_empty(l);
        end_transaction(l);
      end;
    end;

    for w: 0..WRITE_ENTRIES-1 do
      if w < wq_count then
        if wq[w].agent = x then
          wq[w].drop_ack := true;
        end;
      end;
    end;

    -- locks: hand on a held lock, remove waiting nodes
    was_holder := lock_count > 0 & lock_queue[0] = x;
    i := 0;
    while i < lock_count do
      if lock_queue[i] = x then
        for j: 0..LOCK_NODES-2 do
          if j >= i & j + 1 < lock_count then
            lock_queue[j] := lock_queue[j + 1];
          end;
        end;
        undefine lock_queue[lock_count - 1];
        lock_count := lock_count - 1;
      else
        i := i + 1;
      end;
    end;
    if was_holder & lock_count > 0 then
      send_lock_grant(lock_queue[0]);
    end;
    settle();
  end;

  rule "walk clears the agent"
    walking[x]
  ==>
  begin
    walking[x] := false;
    if entry.valid then
      entry.present[x] := false;
      if entry.owner = x then
        entry.owner := NONE;
      end;
      if !holders_left() & !busy_line(entry.tag) then
        free_entry();
      end;
    end;
    settle();
  end;

end;

-- PROPERTIES

invariant "single writer or many readers"
  forall l: line_t do
    forall a: agent_t do
      copy[a][l].st = C_O ->
        forall b: agent_t do b != a -> copy[b][l].st = C_I end
    end
  end;

invariant "directory entry is owned or shared, never both"
  entry.valid & entry.owner != NONE ->
    forall b: agent_t do !entry.present[b] end;

invariant "every copy has a filter entry"
  forall l: line_t do
    forall a: agent_t do
      copy[a][l].st = C_S -> (hit(l) & (entry.present[a] | entry.owner = a))
    end
  end;

invariant "an owned copy is the recorded owner"
  forall l: line_t do
    forall a: agent_t do
      copy[a][l].st = C_O -> (hit(l) & entry.owner = a)
    end
  end;

invariant "a shared copy holds the last value written"
  forall l: line_t do
    forall a: agent_t do
      copy[a][l].st = C_S -> copy[a][l].val = home_val[l]
    end
  end;

invariant "memory holds the last value once no write is pending"
  forall l: line_t do
    !write_pending(l) -> mem[l] = home_val[l]
  end;

invariant "a down agent holds nothing and, after the walk, is in no entry"
  forall x: agent_t do
    !link_up[x] ->
      ((forall l: line_t do copy[x][l].st = C_I end)
       & !lock_holds[x] & req_kind[x] = K_NONE
       & (!walking[x] & entry.valid -> (!entry.present[x] & entry.owner != x)))
  end;

invariant "victim way stays reserved until the hand-over"
  evict.valid -> (hit(evict.line) & trk[evict.requester].phase = T_EVICT);

invariant "one lock holder"
  forall a: agent_t do
    lock_holds[a] -> forall b: agent_t do b != a -> !lock_holds[b] end
  end;

invariant "lock holder is the head of the lock's queue"
  forall a: agent_t do
    lock_holds[a] -> (lock_count > 0 & lock_queue[0] = a)
  end;

liveness "every request, lock and write is answered"
  (forall a: agent_t do
     req_kind[a] = K_NONE & !lock_waits[a] & trk[a].phase = T_IDLE
     & acks_due_count[a] = 0 & !walking[a]
   end)
  & !evict.valid & wq_count = 0;

-- REACHED STATES

cover "HN1: release-class message of the victim's owner meets its eviction"
  evict.valid & exists a: agent_t do rel_in_flight(a, evict.line) end;
cover "HN2: data arrives after the snoop of a read-shared"
  exists a: agent_t do
    req_snooped[a] & req_kind[a] = K_RS & answer[a].kind = A_DATA
  end;
cover "HN2: grant arrives after the snoop of a get-ownership"
  exists a: agent_t do
    req_snooped[a] & req_kind[a] = K_GO & answer[a].kind = A_GRANT
  end;
cover "HN2: read-unique data after its snoop"
  exists a: agent_t do
    req_snooped[a] & req_kind[a] = K_RU & answer[a].kind = A_DATA
  end;
cover "H5 wait"
  exists a: agent_t do trk[a].phase = T_H5 end;
cover "eviction queued behind a request of its line"
  evict.valid & evict.queued;
cover "eviction queued behind a request in H5"
  evict.valid & evict.queued & exists a: agent_t do trk[a].phase = T_H5 & trk[a].line = evict.line end;
cover "eviction waits for a PENDING owner"
  evict.valid & evict.owner_wait != NONE;
cover "request waits for a PENDING owner"
  exists a: agent_t do trk[a].phase = T_SNOOP & trk[a].owner_wait != NONE end;
cover "relock from the holder"
  exists a: agent_t do lock_holds[a] & lock_waits[a] & lock_count = 2 & lock_queue[1] = a end;
cover "three in the lock queue"
  lock_count = 3;
cover "snoop outstanding at an agent whose link may still go down"
  drops_left > 0 & exists x: agent_t do snp_count[x] > 0 end;
cover "link-down of the lock holder with a waiter"
  exists x: agent_t do !link_up[x] & lock_count > 0 & lock_grant[lock_queue[0]] end;
cover "ordered write-line on its way into an H11 refusal"
  refusal[BRIDGE] & rel_count[BRIDGE] > 0 & rel[BRIDGE][0].kind = WRITE_LINE;
cover "write-line with bad data"
  bad_left = 0 & exists i: 0..WRITE_ENTRIES-1 do i < wq_count & wq[i].skip end;
cover "memory read held behind a write"
  exists a: agent_t do trk[a].phase = T_MEM & write_pending(trk[a].line) end;
cover "write entries full with a write-line waiting"
  wq_count = WRITE_ENTRIES & exists a: agent_t do rel_count[a] > 0 & rel[a][0].kind = WRITE_LINE end;
cover "request of a down agent still collecting snoops"
  exists a: agent_t do trk[a].phase = T_SNOOP & trk[a].ended end;
cover "three transactions queued on one line"
  exists l: line_t do chain_count[l] = 3 end;
