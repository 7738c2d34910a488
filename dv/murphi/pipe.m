-- Cycle model of the write engine: tracker table, snoop pipeline, commit
-- pipeline and the release-class out queue, two trackers, two lines, four
-- writes of one ordered domain. Every firing of "clock" is one cycle of the
-- engine. The home and the CPU act between cycles, so any fabric latency of
-- zero or more cycles is covered. Commit select reserves room in the out
-- queue, and a flit takes its credit when it leaves the queue. The home may
-- refuse a write-line for bad data (H10) and then refuses the rest of the
-- domain (H11). Left out: write-acks and the burst table, the DAT out queue
-- and its credits, SRSP credits (always free), the write buffer port shared
-- by merges and commit reads, faults inside the bridge, flush, link-down and
-- CPU data versions.

const
  RETRY_MAX: 2;
  WRITES: 4;           -- lines of the domain in AW order
  MERGE_CYCLES: 2;     -- read, merge and write back of the two rows
  ACQ_CREDITS: 2;
  REL_CREDITS: 1;      -- two lines never use more than two credits
  REL_QUEUE: 2;        -- release-class out queue
  PARITY_ERRORS: 1;    -- write-lines that reach the home with bad data
  SNOOP_LIMIT: 6;

type
  trk_t: 0..1;
  trk_sel_t: 0..2;     -- 2 is none
  line_t: 0..1;
  line_sel_t: 0..2;    -- 2 is none
  write_t: 0..WRITES-1;
  retry_t: 0..RETRY_MAX;
  age_t: 0..SNOOP_LIMIT;

  agent_t: enum { NOBODY, BRIDGE, CPU };
  srsp_t: enum { NO_RSP, RETURNED, PENDING };

  tstate_t: enum {
    T_FREE,
    T_WAIT,      -- older tracker of the same line not yet sent
    T_ISSUE,     -- get-ownership to send
    T_REQ,       -- get-ownership outstanding
    T_OWNED,
    T_RELEASE,   -- release to send after a grant with snoop-seen
    T_COMMIT     -- selected, in the commit pipeline
  };

  tracker_t: record
    st: tstate_t;
    line: line_t;
    first: write_t;     -- oldest write held
    last: write_t;      -- newest write held
    seen: boolean;
    urgent: boolean;
    merge: 0..MERGE_CYCLES;
    merge_write: write_t;
    retries: retry_t;
    grants: 0..RETRY_MAX+1;
  end;

  table_t: array [trk_t] of tracker_t;

  -- snoop pipeline
  snoop_reg_t: record
    valid: boolean;
    line: line_t;
    age: age_t;
  end;

  snoop_cmp_t: record
    valid: boolean;
    line: line_t;
    age: age_t;
    match: array [trk_t] of boolean;
  end;

  snoop_red_t: record
    valid: boolean;
    line: line_t;
    age: age_t;
    hit: trk_sel_t;
  end;

  snoop_rsp_t: record
    valid: boolean;
    line: line_t;
    age: age_t;
    answer: srsp_t;
  end;

  -- commit pipeline
  commit_t: record
    valid: boolean;
    trk: trk_t;
    first: write_t;
    last: write_t;
  end;

  -- REQ channel
  acq_msg_t: record
    trk: trk_t;
    line: line_t;
  end;

  rel_kind_t: enum { WRITE_LINE, RELEASE };

  rel_msg_t: record
    kind: rel_kind_t;
    line: line_t;
    first: write_t;
    last: write_t;
  end;

  busy_phase_t: enum { WAIT_SNOOP, WAIT_RELEASE };

var
  trk: table_t;
  next_write: 0..WRITES;

  snoop_reg: snoop_reg_t;
  snoop_cmp: snoop_cmp_t;
  snoop_red: snoop_red_t;
  snoop_rsp: snoop_rsp_t;

  read0: commit_t;      -- first buffer read
  read1: commit_t;      -- second buffer read
  send: commit_t;

  acq: array [0..ACQ_CREDITS-1] of acq_msg_t;
  acq_count: 0..ACQ_CREDITS;
  acq_credits: 0..ACQ_CREDITS;
  rel_out: array [0..REL_QUEUE-1] of rel_msg_t;
  rel_out_count: 0..REL_QUEUE;
  rel: array [0..REL_CREDITS-1] of rel_msg_t;
  rel_count: 0..REL_CREDITS;
  rel_credits: 0..REL_CREDITS;
  snp: array [line_t] of boolean;
  srsp: array [line_t] of srsp_t;
  grant: array [trk_t] of boolean;

  owner: array [line_t] of agent_t;
  busy: array [line_t] of boolean;
  phase: array [line_t] of busy_phase_t;
  cpu_owns: array [line_t] of boolean;
  cpu_req: array [line_t] of boolean;

  refusing: boolean;            -- H11 refusal of the domain
  parity_errors: 0..PARITY_ERRORS;
  h11_refusal: boolean;         -- a write-line refused under H11 alone

  applied: array [write_t] of boolean;
  refused: array [write_t] of boolean;

-- HELPERS

function holds(st: tstate_t): boolean;
begin
  return st = T_ISSUE | st = T_REQ | st = T_OWNED | st = T_RELEASE;
end;

-- Head of the chain: no older tracker still uncommitted.
function is_head(table: table_t; t: trk_t): boolean;
begin
  for u: trk_t do
    if u != t & table[u].st != T_FREE & table[u].st != T_COMMIT
       & table[u].first < table[t].first then
      return false;
    end;
  end;
  return true;
end;

procedure free_tracker(t: trk_t);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure clear_snoop_reg();
begin
  undefine snoop_reg;
  snoop_reg.valid := false;
end;

procedure clear_commit(var stage: commit_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure push_out(kind: rel_kind_t; line: line_t; first: write_t; last: write_t);
begin
  assert rel_out_count < REL_QUEUE "release-class flit without room in the out queue";
  rel_out[rel_out_count].kind := kind;
  rel_out[rel_out_count].line := line;
  if kind = WRITE_LINE then
    rel_out[rel_out_count].first := first;
    rel_out[rel_out_count].last := last;
  end;
  rel_out_count := rel_out_count + 1;
end;

-- The head of the out queue goes on the pins with a credit.
procedure send_out();
begin
  assert rel_count < REL_CREDITS "release-class flit without a credit";
  rel_credits := rel_credits - 1;
  rel[rel_count] := rel_out[0];
  rel_count := rel_count + 1;
  if rel_out_count = 2 then
    rel_out[0] := rel_out[1];
  end;
  undefine rel_out[rel_out_count - 1];
  rel_out_count := rel_out_count - 1;
end;

procedure serve_cpu(l: line_t);
begin
  assert owner[l] != BRIDGE "CPU served while the bridge owns the line";
  cpu_owns[l] := true;
  owner[l] := CPU;
  cpu_req[l] := false;
  busy[l] := false;
  undefine phase[l];
end;

startstate
begin
  for t: trk_t do
    free_tracker(t);
    grant[t] := false;
  end;
  next_write := 0;

  clear_snoop_reg();
  undefine snoop_cmp;
  snoop_cmp.valid := false;
  undefine snoop_red;
  snoop_red.valid := false;
  undefine snoop_rsp;
  snoop_rsp.valid := false;

  clear_commit(read0);
  clear_commit(read1);
  clear_commit(send);

  undefine acq;
  acq_count := 0;
  acq_credits := ACQ_CREDITS;
  undefine rel_out;
  rel_out_count := 0;
  undefine rel;
  rel_count := 0;
  rel_credits := REL_CREDITS;
  refusing := false;
  parity_errors := 0;
  h11_refusal := false;

  for l: line_t do
    snp[l] := false;
    srsp[l] := NO_RSP;
    owner[l] := NOBODY;
    busy[l] := false;
    undefine phase[l];
    cpu_owns[l] := false;
    cpu_req[l] := false;
  end;
  for w: write_t do
    applied[w] := false;
    refused[w] := false;
  end;
end;

-- ENGINE CLOCK

-- Inputs of one cycle: at most one SNP flit, one grant and one new line,
-- and the tracker that asks for the REQ slot if the send stage leaves it
-- free. Lines are symmetric, so the first write goes to line 0.
ruleset snoop_in: line_sel_t; grant_in: trk_sel_t; line_in: line_sel_t;
        pick: trk_sel_t do
rule "clock"
  (snoop_in = 2 | snp[snoop_in])
  & (grant_in = 2 | grant[grant_in])
  & (line_in = 2 | (next_write < WRITES & (next_write > 0 | line_in = 0)))
  & (pick = 2 | trk[pick].st = T_ISSUE | trk[pick].st = T_RELEASE)
==>
var
  old: table_t;
  head: array [trk_t] of boolean;
  selected: trk_sel_t;
  slot_used: boolean;
  answer: srsp_t;
  tail: trk_sel_t;
  merge_into: trk_sel_t;
  spare: trk_sel_t;
  same_line: boolean;
  hits: 0..2;
  hit: trk_sel_t;
  room: 0..REL_QUEUE;
  departs: boolean;
begin
  old := trk;

  -- Room seen by this cycle's commit select and release: entries queued or
  -- reserved by a line in the commit pipeline at the start of the cycle.
  room := REL_QUEUE - rel_out_count;
  if read0.valid then room := room - 1; end;
  if read1.valid then room := room - 1; end;
  if send.valid then room := room - 1; end;
  departs := rel_out_count > 0 & rel_credits > 0;
  for t: trk_t do
    head[t] := old[t].st != T_FREE & is_head(old, t);
  end;

  -- A new line that merges into the tail tracker holds that tracker out of
  -- this cycle's commit selection. Urgent trackers, trackers on their final
  -- attempt and trackers already merging take no merge.
  merge_into := 2;
  if line_in != 2 then
    tail := 2;
    for t: trk_t do
      if old[t].st != T_FREE & (tail = 2 | old[t].first > old[tail].first) then
        tail := t;
      end;
    end;
    if tail != 2 & old[tail].line = line_in & old[tail].st != T_COMMIT
       & !old[tail].urgent & old[tail].merge = 0 & old[tail].retries < RETRY_MAX then
      merge_into := tail;
    end;
  end;

  -- respond
  if snoop_rsp.valid then
    assert snoop_rsp.age <= SNOOP_LIMIT "snoop answered late";
    if srsp[snoop_rsp.line] != NO_RSP then
      error "snoop-response slot busy";
    end;
    srsp[snoop_rsp.line] := snoop_rsp.answer;
  end;

  -- out queue, ahead of this cycle's push
  if departs then
    send_out();
  end;

  -- commit send
  slot_used := false;
  if send.valid then
    if owner[trk[send.trk].line] != BRIDGE then
      error "write-line sent for a line the home does not give the bridge";
    end;
    push_out(WRITE_LINE, trk[send.trk].line, send.first, send.last);
    free_tracker(send.trk);
    slot_used := true;
  end;

  -- second buffer read
  if read1.valid then
    if trk[read1.trk].first != read1.first | trk[read1.trk].last != read1.last then
      error "line changed between the two buffer reads";
    end;
    send := read1;
  else
    clear_commit(send);
  end;

  -- first buffer read
  if read0.valid then
    read1.valid := true;
    read1.trk := read0.trk;
    read1.first := trk[read0.trk].first;
    read1.last := trk[read0.trk].last;
  else
    clear_commit(read1);
  end;

  -- commit select
  selected := 2;
  clear_commit(read0);
  for t: trk_t do
    if selected = 2 & old[t].st = T_OWNED & head[t] & old[t].merge = 0
       & merge_into != t & room > 0 then
      selected := t;
    end;
  end;
  if selected != 2 then
    trk[selected].st := T_COMMIT;
    trk[selected].urgent := false;
    room := room - 1;
    read0.valid := true;
    read0.trk := selected;
  end;

  -- grant
  if grant_in != 2 then
    grant[grant_in] := false;
    if old[grant_in].st != T_REQ then
      error "grant to a tracker without an outstanding get-ownership";
    end;
    assert trk[grant_in].grants < RETRY_MAX + 1 "write needs more than RETRY_MAX+1 grants";
    trk[grant_in].grants := trk[grant_in].grants + 1;
    if !trk[grant_in].seen then
      trk[grant_in].st := T_OWNED;
    elsif head[grant_in] then
      trk[grant_in].st := T_OWNED;
      trk[grant_in].urgent := true;
      trk[grant_in].seen := false;
    else
      assert trk[grant_in].retries < RETRY_MAX "give-up after the retry budget is spent";
      trk[grant_in].retries := trk[grant_in].retries + 1;
      trk[grant_in].seen := false;
      trk[grant_in].st := T_RELEASE;
    end;
  end;

  -- snoop decide, on the table after this cycle's grant
  if snoop_red.valid then
    answer := PENDING;
    if snoop_red.hit != 2 then
      hit := snoop_red.hit;
      if trk[hit].st != T_FREE & trk[hit].line != snoop_red.line then
        error "snoop decision on a tracker reused since the compare";
      end;
      if trk[hit].st = T_OWNED then
        -- An owned head answers PENDING even while being merged into,
        -- because a given-up head could exceed the retry bound.
        if head[hit] then
          trk[hit].urgent := true;
        else
          assert trk[hit].retries < RETRY_MAX "give-up after the retry budget is spent";
          trk[hit].retries := trk[hit].retries + 1;
          trk[hit].seen := false;
          trk[hit].st := T_ISSUE;
          answer := RETURNED;
        end;
      elsif trk[hit].st = T_REQ then
        trk[hit].seen := true;
      end;
    end;
    snoop_rsp.valid := true;
    snoop_rsp.line := snoop_red.line;
    snoop_rsp.age := snoop_red.age + 1;
    snoop_rsp.answer := answer;
  else
    undefine snoop_rsp;
    snoop_rsp.valid := false;
  end;

  -- snoop reduce
  if snoop_cmp.valid then
    hits := 0;
    hit := 2;
    for t: trk_t do
      if snoop_cmp.match[t] then
        hits := hits + 1;
        hit := t;
      end;
    end;
    assert hits <= 1 "snoop matches two trackers";
    snoop_red.valid := true;
    snoop_red.line := snoop_cmp.line;
    snoop_red.age := snoop_cmp.age + 1;
    snoop_red.hit := hit;
  else
    undefine snoop_red;
    snoop_red.valid := false;
  end;

  -- snoop compare, against trackers that request or hold ownership
  if snoop_reg.valid then
    snoop_cmp.valid := true;
    snoop_cmp.line := snoop_reg.line;
    snoop_cmp.age := snoop_reg.age + 1;
    for t: trk_t do
      snoop_cmp.match[t] := holds(old[t].st) & old[t].line = snoop_reg.line;
    end;
  else
    undefine snoop_cmp;
    snoop_cmp.valid := false;
  end;

  -- snoop register
  if snoop_in != 2 then
    snp[snoop_in] := false;
    snoop_reg.valid := true;
    snoop_reg.line := snoop_in;
    snoop_reg.age := 1;
  else
    clear_snoop_reg();
  end;

  -- merge progress
  for t: trk_t do
    if old[t].st != T_FREE & old[t].merge > 0 then
      if trk[t].st = T_FREE | trk[t].st = T_COMMIT then
        error "merge into a tracker that is committing";
      end;
      trk[t].merge := old[t].merge - 1;
      if trk[t].merge = 0 then
        trk[t].last := trk[t].merge_write;
        undefine trk[t].merge_write;
      end;
    end;
  end;

  -- new line: merge into the tail tracker, or allocate
  if line_in != 2 then
    spare := 2;
    same_line := false;
    for t: trk_t do
      if trk[t].st = T_FREE then
        spare := t;
      elsif trk[t].line = line_in then
        same_line := true;
      end;
    end;
    if merge_into != 2 then
      if trk[merge_into].st = T_FREE | trk[merge_into].st = T_COMMIT then
        error "merge into a tracker that is committing";
      end;
      trk[merge_into].merge := MERGE_CYCLES;
      trk[merge_into].merge_write := next_write;
      next_write := next_write + 1;
    elsif spare != 2 then
      if same_line then
        trk[spare].st := T_WAIT;
      else
        trk[spare].st := T_ISSUE;
      end;
      trk[spare].line := line_in;
      trk[spare].first := next_write;
      trk[spare].last := next_write;
      trk[spare].seen := false;
      trk[spare].urgent := false;
      trk[spare].merge := 0;
      trk[spare].retries := 0;
      trk[spare].grants := 0;
      next_write := next_write + 1;
    end;
  end;

  -- same-line wait ends once every older tracker of the line has sent
  for t: trk_t do
    if old[t].st = T_WAIT & trk[t].st = T_WAIT then
      same_line := false;
      for u: trk_t do
        if u != t & old[u].st != T_FREE & old[u].line = old[t].line
           & old[u].first < old[t].first then
          same_line := true;
        end;
      end;
      if !same_line then
        trk[t].st := T_ISSUE;
      end;
    end;
  end;

  -- REQ slot: write-line first, then release or get-ownership. A
  -- get-ownership goes on the pins at once, unless a release-class flit
  -- takes them in this cycle.
  if pick != 2 & !slot_used then
    if old[pick].st = T_RELEASE & trk[pick].st = T_RELEASE & room > 0 then
      room := room - 1;
      push_out(RELEASE, trk[pick].line, 0, 0);
      trk[pick].st := T_ISSUE;
    elsif old[pick].st = T_ISSUE & trk[pick].st = T_ISSUE & acq_credits > 0
          & !departs & (trk[pick].retries < RETRY_MAX | head[pick]) then
      acq_credits := acq_credits - 1;
      acq[acq_count].trk := pick;
      acq[acq_count].line := trk[pick].line;
      acq_count := acq_count + 1;
      trk[pick].st := T_REQ;
    end;
  end;
end;
end;

-- HOME AND CPU

rule "home serves bridge get-ownership"
  acq_count > 0 & !busy[acq[0].line] & owner[acq[0].line] != BRIDGE
==>
var t: trk_t;
    l: line_t;
begin
  t := acq[0].trk;
  l := acq[0].line;
  if acq_count = 2 then
    acq[0] := acq[1];
  end;
  undefine acq[acq_count - 1];
  acq_count := acq_count - 1;
  acq_credits := acq_credits + 1;

  cpu_owns[l] := false;
  owner[l] := BRIDGE;
  if grant[t] then
    error "second grant queued for one tracker";
  end;
  grant[t] := true;
end;

ruleset l: line_t do
  rule "CPU asks for ownership"
    !cpu_req[l] & !cpu_owns[l]
  ==>
  begin
    cpu_req[l] := true;
  end;

  rule "CPU evicts"
    cpu_owns[l]
  ==>
  begin
    cpu_owns[l] := false;
    owner[l] := NOBODY;
  end;

  rule "home serves CPU request"
    cpu_req[l] & !busy[l]
  ==>
  begin
    if owner[l] = BRIDGE then
      if snp[l] then
        error "second snoop queued for one line";
      end;
      snp[l] := true;
      busy[l] := true;
      phase[l] := WAIT_SNOOP;
    else
      serve_cpu(l);
    end;
  end;

  rule "home takes snoop-response"
    srsp[l] != NO_RSP
  ==>
  begin
    if !busy[l] then
      error "snoop-response without a snoop";
    end;
    if phase[l] != WAIT_SNOOP then
      error "second snoop-response";
    end;
    if srsp[l] = RETURNED then
      if owner[l] != BRIDGE then
        error "RETURNED for a line the bridge does not own";
      end;
      owner[l] := NOBODY;
      serve_cpu(l);
    elsif owner[l] != BRIDGE then
      serve_cpu(l);
    else
      phase[l] := WAIT_RELEASE;
    end;
    srsp[l] := NO_RSP;
  end;
end;

-- A write-line with bad data (H10), or any write-line of the domain once one
-- was refused (H11), is not merged and ends the bridge's ownership.
ruleset bad_data: boolean do
  rule "home takes release-class message"
    rel_count > 0
    & (!bad_data | (rel[0].kind = WRITE_LINE & parity_errors < PARITY_ERRORS))
  ==>
  var msg: rel_msg_t;
  begin
    msg := rel[0];
    if rel_count = 2 then
      rel[0] := rel[1];
    end;
    undefine rel[rel_count - 1];
    rel_count := rel_count - 1;
    rel_credits := rel_credits + 1;

    if owner[msg.line] != BRIDGE then
      error "stale release-class message";
    end;
    owner[msg.line] := NOBODY;
    if msg.kind = WRITE_LINE then
      if bad_data then
        parity_errors := parity_errors + 1;
        refusing := true;
      elsif refusing then
        h11_refusal := true;
      end;
      for w: write_t do
        if w >= msg.first & w <= msg.last then
          if refusing then
            refused[w] := true;
          else
            applied[w] := true;
          end;
        end;
      end;
    end;
    if busy[msg.line] & phase[msg.line] = WAIT_RELEASE then
      serve_cpu(msg.line);
    end;
  end;
end;

-- PROPERTIES

invariant "bridge owns only what the home records"
  forall t: trk_t do
    (trk[t].st = T_OWNED | trk[t].st = T_COMMIT) -> owner[trk[t].line] = BRIDGE
  end;

invariant "CPU owns only what the home records"
  forall l: line_t do
    cpu_owns[l] -> owner[l] = CPU
  end;

invariant "one tracker per line requests or holds it"
  !((holds(trk[0].st) | trk[0].st = T_COMMIT)
    & (holds(trk[1].st) | trk[1].st = T_COMMIT)
    & trk[0].line = trk[1].line);

invariant "snoop-seen only on an outstanding get-ownership"
  forall t: trk_t do
    (trk[t].st != T_FREE & trk[t].st != T_WAIT) -> (trk[t].seen -> trk[t].st = T_REQ)
  end;

invariant "domain order at the home"
  forall w: write_t do
    (w > 0 & applied[w]) -> applied[w - 1]
  end;

invariant "no write both applied and refused"
  forall w: write_t do
    !(applied[w] & refused[w])
  end;

invariant "release-class credits are kept"
  rel_count + rel_credits = REL_CREDITS;

-- PENDING promises a release-class message for the line.
invariant "home waits only for a release-class message that will come"
  forall l: line_t do
    (busy[l] & phase[l] = WAIT_RELEASE) ->
      ((exists i: 0..REL_CREDITS-1 do i < rel_count & rel[i].line = l end)
       | (exists i: 0..REL_QUEUE-1 do i < rel_out_count & rel_out[i].line = l end)
       | (exists t: trk_t do
            trk[t].st != T_FREE & trk[t].line = l
            & (trk[t].st = T_OWNED | trk[t].st = T_RELEASE | trk[t].st = T_COMMIT
               | (trk[t].st = T_REQ & grant[t] & trk[t].seen))
          end))
  end;

liveness "every write visible or refused, and all idle"
  next_write = WRITES
  & (forall w: write_t do applied[w] | refused[w] end)
  & (forall t: trk_t do trk[t].st = T_FREE & !grant[t] end)
  & !snoop_reg.valid & !snoop_cmp.valid & !snoop_red.valid & !snoop_rsp.valid
  & !read0.valid & !read1.valid & !send.valid
  & acq_count = 0 & rel_count = 0 & rel_out_count = 0
  & (forall l: line_t do !snp[l] & srsp[l] = NO_RSP & !busy[l] end);

-- REACHED STATES

cover "snoop returns an owned line" exists l: line_t do srsp[l] = RETURNED end;
cover "snoop while being merged into" exists t: trk_t do trk[t].st = T_OWNED & trk[t].merge > 0 end;
cover "retry budget spent" exists t: trk_t do trk[t].st = T_ISSUE & trk[t].retries = RETRY_MAX end;
cover "release after grant with snoop-seen" exists t: trk_t do trk[t].st = T_RELEASE end;
cover "same-line wait" exists t: trk_t do trk[t].st = T_WAIT end;
cover "urgent commit" exists t: trk_t do trk[t].st = T_OWNED & trk[t].urgent end;
cover "two lines in the commit pipeline" read0.valid & send.valid;
cover "three writes in one line" exists t: trk_t do trk[t].st = T_COMMIT & trk[t].first = 0 & trk[t].last = 2 end;
cover "home waits for a release" exists l: line_t do busy[l] & phase[l] = WAIT_RELEASE end;
cover "grant in flight with snoop-seen" exists t: trk_t do trk[t].st = T_REQ & trk[t].seen & grant[t] end;
cover "write-line waits in the out queue for a credit" exists i: 0..REL_QUEUE-1 do i < rel_out_count & rel_out[i].kind = WRITE_LINE end & rel_credits = 0;
cover "out queue and commit pipeline both hold a line" rel_out_count > 0 & (read0.valid | read1.valid | send.valid);
cover "write-line refused for bad data" parity_errors = PARITY_ERRORS & exists w: write_t do refused[w] end;
cover "later write-line refused under H11" h11_refusal;
cover "write-line on its way into a refusal" refusing & rel_count > 0 & rel[0].kind = WRITE_LINE;
