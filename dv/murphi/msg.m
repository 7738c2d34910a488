-- Message model of the write engine against the home node. Bridge, home and
-- one CPU cache share two lines. Tracker 0 is older than tracker 1 in one
-- ordered domain, and each tracker carries one write. The home may refuse a
-- write-line for a data parity error (H10) and then refuses the rest of the
-- domain until the link goes down (H11). Left out: the read engine and its
-- read-once, error grants, parity faults inside the bridge, flush and
-- parking, and the CPU's own request and response channels, whose transfers
-- are taken atomically with the home step that serves them.

const
  RETRY_MAX: 2;      -- give-ups before the final get-ownership at the head
  MERGES: 2;         -- extra same-line writes merged into the tail tracker
  CPU_WRITES: 2;     -- versions the CPU may create per line
  LINK_DROPS: 1;     -- link-down and bring-up events
  PARITY_ERRORS: 1;  -- write-lines that arrive with a data parity error
  QUEUE: 2;

type
  line_t: 0..1;
  trk_t: 0..1;
  slot_t: 0..QUEUE-1;
  count_t: 0..QUEUE;
  ver_t: 0..CPU_WRITES+2;
  retry_t: 0..RETRY_MAX;
  grant_count_t: 0..RETRY_MAX+1;

  agent_t: enum { NOBODY, BRIDGE, CPU };

  -- bridge tracker
  tstate_t: enum {
    T_FREE,     -- never allocated
    T_ISSUE,    -- get-ownership to send
    T_REQ,      -- get-ownership outstanding
    T_OWNED,
    T_RELEASE,  -- release to send after a grant with snoop-seen
    T_SENT,     -- write-line sent, waiting for its write-ack
    T_MERGED,   -- merged into the older tracker of the same line
    T_DONE
  };

  tracker_t: record
    st: tstate_t;
    line: line_t;
    seen: boolean;     -- snoop-seen
    urgent: boolean;   -- answered PENDING while owned, must commit
    merging: boolean;
    retries: retry_t;
  end;

  bresp_t: enum { NO_B, B_OKAY, B_SLVERR };

  -- ghost bookkeeping per write
  score_t: record
    grants: grant_count_t;
    applied: boolean;
    late: boolean;     -- allocated after a link bring-up
    b: bresp_t;
  end;

  -- channels
  acq_msg_t: record
    trk: trk_t;
    line: line_t;
  end;

  rel_kind_t: enum { WRITE_LINE, RELEASE };

  rel_msg_t: record
    kind: rel_kind_t;
    trk: trk_t;
    line: line_t;
  end;

  ack_msg_t: record
    trk: trk_t;
    err: boolean;
  end;

  srsp_t: enum { NO_RSP, RETURNED, PENDING };

  -- home
  busy_kind_t: enum { FREE_LINE, CPU_GETOWN, CPU_READ };
  busy_phase_t: enum { WAIT_SNOOP, WAIT_RELEASE };

  busy_t: record
    kind: busy_kind_t;
    phase: busy_phase_t;
  end;

  -- CPU cache
  cstate_t: enum { C_I, C_S, C_M };
  creq_t: enum { NO_REQ, REQ_GETOWN, REQ_READ };

var
  trk: array [trk_t] of tracker_t;
  score: array [trk_t] of score_t;
  merges_left: 0..MERGES;

  acq: array [slot_t] of acq_msg_t;
  acq_count: count_t;
  rel: array [slot_t] of rel_msg_t;
  rel_count: count_t;
  snp: array [line_t] of boolean;
  srsp: array [line_t] of srsp_t;
  grant: array [trk_t] of boolean;
  ack: array [slot_t] of ack_msg_t;
  ack_count: count_t;

  owner: array [line_t] of agent_t;
  sharer: array [line_t] of boolean;
  mem: array [line_t] of ver_t;
  busy: array [line_t] of busy_t;
  refusing: boolean;                 -- H11 refusal of the domain
  parity_errors: 0..PARITY_ERRORS;

  cst: array [line_t] of cstate_t;
  cval: array [line_t] of ver_t;
  creq: array [line_t] of creq_t;
  cpu_writes: array [line_t] of 0..CPU_WRITES;
  latest: array [line_t] of ver_t;

  link_up: boolean;
  link_drops: 0..LINK_DROPS;

-- HELPERS

function is_head(t: trk_t): boolean;
begin
  if t = 0 then
    return true;
  end;
  return trk[0].st = T_SENT | trk[0].st = T_DONE;
end;

function is_tail(t: trk_t): boolean;
begin
  if t = 1 then
    return trk[1].st != T_FREE & trk[1].st != T_MERGED & trk[1].st != T_DONE;
  end;
  return trk[1].st = T_FREE | trk[1].st = T_MERGED;
end;

function uncommitted(t: trk_t): boolean;
begin
  return trk[t].st = T_ISSUE | trk[t].st = T_REQ | trk[t].st = T_OWNED
       | trk[t].st = T_RELEASE;
end;

procedure clear_tracker(t: trk_t; b: bresp_t);
begin
  undefine trk[t];
  trk[t].st := T_DONE;
  score[t].b := b;
end;

procedure push_rel(kind: rel_kind_t; t: trk_t);
begin
  assert rel_count < QUEUE "release-class queue overflow";
  rel[rel_count].kind := kind;
  rel[rel_count].trk := t;
  rel[rel_count].line := trk[t].line;
  rel_count := rel_count + 1;
end;

procedure pop_rel();
begin
  if rel_count = 2 then
    rel[0] := rel[1];
  end;
  undefine rel[rel_count - 1];
  rel_count := rel_count - 1;
end;

procedure pop_acq();
begin
  if acq_count = 2 then
    acq[0] := acq[1];
  end;
  undefine acq[acq_count - 1];
  acq_count := acq_count - 1;
end;

procedure pop_ack();
begin
  if ack_count = 2 then
    ack[0] := ack[1];
  end;
  undefine ack[ack_count - 1];
  ack_count := ack_count - 1;
end;

procedure give_up(t: trk_t);
begin
  assert trk[t].retries < RETRY_MAX "give-up after the retry budget is spent";
  trk[t].retries := trk[t].retries + 1;
  trk[t].seen := false;
  trk[t].urgent := false;
  trk[t].st := T_ISSUE;
end;

-- Home completes a CPU request once the bridge no longer owns the line.
procedure serve_cpu(l: line_t; kind: busy_kind_t);
begin
  assert owner[l] != BRIDGE "CPU served while the bridge owns the line";
  if kind = CPU_GETOWN then
    cst[l] := C_M;
    cval[l] := mem[l];
    owner[l] := CPU;
    sharer[l] := false;
  else
    cst[l] := C_S;
    cval[l] := mem[l];
    sharer[l] := true;
  end;
  creq[l] := NO_REQ;
  undefine busy[l];
  busy[l].kind := FREE_LINE;
end;

-- Snoop of the CPU is taken in the same step as the home transaction.
procedure invalidate_cpu(l: line_t);
begin
  if cst[l] = C_M then
    mem[l] := cval[l];
  end;
  cst[l] := C_I;
  undefine cval[l];
  sharer[l] := false;
  if owner[l] = CPU then
    owner[l] := NOBODY;
  end;
end;

startstate
begin
  for t: trk_t do
    undefine trk[t];
    trk[t].st := T_FREE;
    score[t].grants := 0;
    score[t].applied := false;
    score[t].late := false;
    score[t].b := NO_B;
  end;
  merges_left := MERGES;

  undefine acq;
  acq_count := 0;
  undefine rel;
  rel_count := 0;
  undefine ack;
  ack_count := 0;
  for l: line_t do
    snp[l] := false;
    srsp[l] := NO_RSP;
    owner[l] := NOBODY;
    sharer[l] := false;
    mem[l] := 0;
    latest[l] := 0;
    undefine busy[l];
    busy[l].kind := FREE_LINE;
    cst[l] := C_I;
    undefine cval[l];
    creq[l] := NO_REQ;
    cpu_writes[l] := 0;
  end;
  for t: trk_t do
    grant[t] := false;
  end;

  refusing := false;
  parity_errors := 0;
  link_up := true;
  link_drops := 0;
end;

-- BRIDGE: ALLOCATION AND MERGE

-- Lines are symmetric, so tracker 0 always takes line 0.
rule "allocate tracker 0"
  link_up & trk[0].st = T_FREE
==>
begin
  trk[0].st := T_ISSUE;
  trk[0].line := 0;
  trk[0].seen := false;
  trk[0].urgent := false;
  trk[0].merging := false;
  trk[0].retries := 0;
  score[0].late := link_drops > 0;
end;

ruleset l: line_t do
  rule "allocate tracker 1"
    link_up & trk[1].st = T_FREE & trk[0].st != T_FREE
  ==>
  begin
    score[1].late := link_drops > 0;
    trk[1].line := l;
    if trk[0].st != T_DONE & trk[0].line = l & uncommitted(0) then
      trk[1].st := T_MERGED;
      trk[0].merging := true;
    else
      trk[1].st := T_ISSUE;
      trk[1].seen := false;
      trk[1].urgent := false;
      trk[1].merging := false;
      trk[1].retries := 0;
    end;
  end;
end;

-- A tracker marked urgent takes no further merge, so its commit cannot be
-- held off by a stream of same-line writes.
ruleset t: trk_t do
  rule "merge more bytes into the tail tracker"
    merges_left > 0 & is_tail(t) & uncommitted(t) & !trk[t].merging
    & !trk[t].urgent
  ==>
  begin
    merges_left := merges_left - 1;
    trk[t].merging := true;
  end;

  rule "merge finishes"
    uncommitted(t) & trk[t].merging
  ==>
  begin
    trk[t].merging := false;
  end;
end;

-- BRIDGE: REQUESTS

ruleset t: trk_t do
  rule "issue get-ownership"
    link_up & trk[t].st = T_ISSUE & acq_count < QUEUE
    & (trk[t].retries < RETRY_MAX | is_head(t))
  ==>
  begin
    acq[acq_count].trk := t;
    acq[acq_count].line := trk[t].line;
    acq_count := acq_count + 1;
    trk[t].st := T_REQ;
  end;

  rule "send release"
    link_up & trk[t].st = T_RELEASE & rel_count < QUEUE
  ==>
  begin
    push_rel(RELEASE, t);
    trk[t].st := T_ISSUE;
  end;

  rule "commit"
    link_up & trk[t].st = T_OWNED & is_head(t) & !trk[t].merging
    & rel_count < QUEUE
  ==>
  begin
    assert owner[trk[t].line] = BRIDGE "write-line sent for a line the home does not give the bridge";
    push_rel(WRITE_LINE, t);
    trk[t].st := T_SENT;
    trk[t].urgent := false;
    trk[t].seen := false;
  end;
end;

-- BRIDGE: RESPONSES

ruleset t: trk_t do
  rule "bridge takes grant"
    grant[t]
  ==>
  begin
    grant[t] := false;
    if trk[t].st != T_REQ then
      error "grant to a tracker without an outstanding get-ownership";
    end;
    assert score[t].grants < RETRY_MAX + 1 "write needs more than RETRY_MAX+1 grants";
    score[t].grants := score[t].grants + 1;

    if !trk[t].seen then
      trk[t].st := T_OWNED;
    elsif is_head(t) then
      trk[t].st := T_OWNED;
      trk[t].urgent := true;
      trk[t].seen := false;
    else
      assert trk[t].retries < RETRY_MAX "give-up after the retry budget is spent";
      trk[t].retries := trk[t].retries + 1;
      trk[t].seen := false;
      trk[t].st := T_RELEASE;
    end;
  end;
end;

-- A write-ack with error status ends the line unwritten but does not fail
-- the domain, because the home refuses the rest of it under H11.
rule "bridge takes write-ack"
  ack_count > 0
==>
var t: trk_t;
    b: bresp_t;
begin
  t := ack[0].trk;
  if ack[0].err then
    b := B_SLVERR;
  else
    assert score[t].applied "write-ack before the write is visible";
    b := B_OKAY;
  end;
  pop_ack();
  if trk[t].st != T_SENT then
    error "write-ack to a tracker that sent no write-line";
  end;
  clear_tracker(t, b);
  if t = 0 & trk[1].st = T_MERGED then
    clear_tracker(1, b);
  end;
end;

-- BRIDGE: SNOOPS

ruleset l: line_t do
  rule "bridge answers snoop"
    snp[l]
  ==>
  var answer: srsp_t;
  begin
    snp[l] := false;
    answer := PENDING;
    for t: trk_t do
      if uncommitted(t) & trk[t].line = l then
        if trk[t].st = T_OWNED then
          -- An owned head answers PENDING even while being merged into,
          -- because a given-up head could exceed the retry bound.
          if is_head(t) then
            trk[t].urgent := true;
          else
            answer := RETURNED;
            give_up(t);
          end;
        elsif trk[t].st = T_REQ then
          -- Snoop-seen may already be set by a snoop aimed at an older,
          -- committed write of the same line. A second snoop leaves it set.
          trk[t].seen := true;
        end;
      end;
    end;
    if srsp[l] != NO_RSP then
      error "snoop-response slot busy";
    end;
    srsp[l] := answer;
  end;
end;

-- HOME

rule "home serves bridge get-ownership"
  link_up & acq_count > 0
  & busy[acq[0].line].kind = FREE_LINE & owner[acq[0].line] != BRIDGE
==>
var t: trk_t;
    l: line_t;
begin
  t := acq[0].trk;
  l := acq[0].line;
  pop_acq();
  invalidate_cpu(l);
  owner[l] := BRIDGE;
  if grant[t] then
    error "second grant queued for one tracker";
  end;
  grant[t] := true;
end;

ruleset l: line_t do
  rule "CPU asks for ownership"
    creq[l] = NO_REQ & cst[l] != C_M
  ==>
  begin
    creq[l] := REQ_GETOWN;
  end;

  rule "CPU reads"
    creq[l] = NO_REQ & cst[l] = C_I
  ==>
  begin
    creq[l] := REQ_READ;
  end;

  rule "CPU writes its owned copy"
    cst[l] = C_M & cpu_writes[l] < CPU_WRITES
  ==>
  begin
    cpu_writes[l] := cpu_writes[l] + 1;
    latest[l] := latest[l] + 1;
    cval[l] := latest[l];
  end;

  rule "CPU evicts"
    cst[l] != C_I & creq[l] = NO_REQ
  ==>
  begin
    if cst[l] = C_M then
      mem[l] := cval[l];
      owner[l] := NOBODY;
    end;
    cst[l] := C_I;
    undefine cval[l];
    sharer[l] := false;
  end;

  rule "home serves CPU request"
    creq[l] != NO_REQ & busy[l].kind = FREE_LINE
  ==>
  var kind: busy_kind_t;
  begin
    if creq[l] = REQ_GETOWN then
      kind := CPU_GETOWN;
    else
      kind := CPU_READ;
    end;
    if owner[l] = BRIDGE then
      if !link_up then
        error "home records the bridge as owner while its link is down";
      end;
      snp[l] := true;
      busy[l].kind := kind;
      busy[l].phase := WAIT_SNOOP;
    else
      serve_cpu(l, kind);
    end;
  end;

  rule "home takes snoop-response"
    srsp[l] != NO_RSP
  ==>
  begin
    if busy[l].kind = FREE_LINE then
      error "snoop-response without a snoop";
    end;
    if busy[l].phase != WAIT_SNOOP then
      error "second snoop-response";
    end;
    if srsp[l] = RETURNED then
      if owner[l] != BRIDGE then
        error "RETURNED for a line the bridge does not own";
      end;
      owner[l] := NOBODY;
      serve_cpu(l, busy[l].kind);
    elsif owner[l] != BRIDGE then
      serve_cpu(l, busy[l].kind);
    else
      busy[l].phase := WAIT_RELEASE;
    end;
    srsp[l] := NO_RSP;
  end;
end;

-- Release-class messages never wait. A write-line that arrives with a data
-- parity error (H10), or any ordered write-line while the domain is refused
-- (H11), is not merged, ends the bridge's ownership and is acknowledged with
-- error status.
ruleset bad_data: boolean do
  rule "home takes release-class message"
    rel_count > 0
    & (!bad_data | (rel[0].kind = WRITE_LINE & parity_errors < PARITY_ERRORS))
  ==>
  var msg: rel_msg_t;
      refused: boolean;
  begin
    msg := rel[0];
    pop_rel();
    if owner[msg.line] != BRIDGE then
      error "stale release-class message";
    end;
    owner[msg.line] := NOBODY;

    if msg.kind = WRITE_LINE then
      if bad_data then
        parity_errors := parity_errors + 1;
      end;
      refused := bad_data | refusing;
      if refused then
        refusing := true;
      else
        latest[msg.line] := latest[msg.line] + 1;
        mem[msg.line] := latest[msg.line];
        score[msg.trk].applied := true;
        if msg.trk = 0 & trk[1].st = T_MERGED then
          score[1].applied := true;
        end;
      end;
      assert ack_count < QUEUE "write-ack queue overflow";
      ack[ack_count].trk := msg.trk;
      ack[ack_count].err := refused;
      ack_count := ack_count + 1;
    end;

    if busy[msg.line].kind != FREE_LINE & busy[msg.line].phase = WAIT_RELEASE then
      serve_cpu(msg.line, busy[msg.line].kind);
    end;
  end;
end;

-- LINK

-- Both sides drop what is in flight in one step. The bridge ends every
-- tracker without a message and answers its burst SLVERR, and the home
-- clears it as owner everywhere and ends the refusal.
rule "link goes down"
  link_up & link_drops < LINK_DROPS
==>
begin
  link_up := false;
  link_drops := link_drops + 1;

  for t: trk_t do
    if trk[t].st != T_FREE & trk[t].st != T_DONE then
      clear_tracker(t, B_SLVERR);
    end;
    grant[t] := false;
  end;
  refusing := false;
  undefine acq;
  acq_count := 0;
  undefine rel;
  rel_count := 0;
  undefine ack;
  ack_count := 0;

  for l: line_t do
    snp[l] := false;
    srsp[l] := NO_RSP;
    if owner[l] = BRIDGE then
      owner[l] := NOBODY;
    end;
    if busy[l].kind != FREE_LINE then
      serve_cpu(l, busy[l].kind);
    end;
  end;
end;

rule "link comes up"
  !link_up
==>
begin
  link_up := true;
end;

-- PROPERTIES

invariant "bridge owns only what the home records"
  forall t: trk_t do
    trk[t].st = T_OWNED -> owner[trk[t].line] = BRIDGE
  end;

invariant "CPU owns only what the home records"
  forall l: line_t do
    (cst[l] = C_M -> owner[l] = CPU) & (cst[l] = C_S -> owner[l] != BRIDGE)
  end;

invariant "one tracker per line requests or holds it"
  !(uncommitted(0) & uncommitted(1) & trk[0].line = trk[1].line);

invariant "current data is the newest version"
  forall l: line_t do
    (cst[l] = C_M -> cval[l] = latest[l])
    & (cst[l] != C_M -> mem[l] = latest[l])
    & (cst[l] = C_S -> cval[l] = mem[l])
  end;

-- A lost link is a fatal fault that only a reset leaves, so a write
-- allocated after the bring-up starts a new order.
invariant "domain order at the home"
  score[1].applied -> (score[0].applied | (score[1].late & !score[0].late));

invariant "B exactly when the write has ended"
  forall t: trk_t do
    (trk[t].st = T_DONE) = (score[t].b != NO_B)
  end;

invariant "B OKAY only for a visible write"
  forall t: trk_t do
    score[t].b = B_OKAY -> score[t].applied
  end;

-- R2: the flag write must not report OKAY over data that was not written.
invariant "flag B OKAY only after data B OKAY"
  (score[1].b = B_OKAY & score[0].late = score[1].late) -> score[0].b = B_OKAY;

liveness "all idle can be reached"
  (forall t: trk_t do trk[t].st = T_FREE | trk[t].st = T_DONE end)
  & acq_count = 0 & rel_count = 0 & ack_count = 0
  & (forall l: line_t do !snp[l] & srsp[l] = NO_RSP & busy[l].kind = FREE_LINE end)
  & (forall t: trk_t do !grant[t] end);

-- REACHED STATES

cover "snoop returns an owned line" exists l: line_t do srsp[l] = RETURNED end;
cover "release after grant with snoop-seen" exists t: trk_t do trk[t].st = T_RELEASE end;
cover "get-ownership held behind own release" acq_count > 0 & owner[acq[0].line] = BRIDGE & rel_count > 0;
cover "retry budget spent" exists t: trk_t do trk[t].st = T_ISSUE & trk[t].retries = RETRY_MAX end;
cover "home waits for a release" exists l: line_t do busy[l].kind != FREE_LINE & busy[l].phase = WAIT_RELEASE end;
cover "same-line merge" trk[1].st = T_MERGED;
cover "link lost with a write in flight" !link_up & exists t: trk_t do score[t].b = B_SLVERR & !score[t].applied end;
cover "write-line refused for bad data" refusing & parity_errors = PARITY_ERRORS;
cover "write-line on its way into a refusal" refusing & parity_errors = PARITY_ERRORS & rel_count > 0 & rel[0].kind = WRITE_LINE;
cover "home waits for a write-line it will refuse" refusing & rel_count > 0 & rel[0].kind = WRITE_LINE & busy[rel[0].line].kind != FREE_LINE & busy[rel[0].line].phase = WAIT_RELEASE;
cover "write after the link ended a refusal" parity_errors = PARITY_ERRORS & !score[0].applied & !score[0].late & score[1].late & score[1].applied;
cover "write after link bring-up" score[1].late & score[1].applied;
cover "CPU data overwritten by the bridge" exists l: line_t do latest[l] = CPU_WRITES + 1 end;
