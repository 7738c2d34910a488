from collections import deque, namedtuple

from dv.model.hn_flit import (
    LINE_BYTES,
    NUM_WAYS,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_WR_ACK,
    OP_WR_LINE,
    OWNING_OPS,
    READ_OPS,
    RESP_OKAY,
    describe,
    line_from_halves,
    merge_bytes,
    op_name,
    set_of,
)

NOBODY = -1
STATE_LIMIT = 4096  # hypotheses kept per line before the model gives up on that line
HISTORY = 24  # events of a line quoted in an error


class ModelLimit(Exception):
    pass


class Req:
    """One acquire-class request as it arrived at the home's pins."""

    def __init__(self, ident, agent, msg, cycle):
        self.id = ident
        self.agent = agent
        self.op = msg.op
        self.txn = msg.txn
        self.line = msg.line
        self.arrival = cycle
        self.dead = False  # its agent's link went down before it was answered
        self.answered = None  # cycle of the answer's first flit
        self.beats = {}  # beat -> (half, dpar, err) seen on DAT out
        self.ar_choices = set()  # memory reads that may have served it

    def __str__(self):
        return f"{op_name(self.op)} of agent {self.agent} txn={self.txn} line={self.line:#x} (cycle {self.arrival})"


class Rel:
    """One release-class message, with its data beats once paired."""

    def __init__(self, ident, agent, msg, cycle):
        self.id = ident
        self.agent = agent
        self.op = msg.op
        self.txn = msg.txn
        self.line = msg.line
        self.mask = msg.mask if msg.op == OP_WR_LINE else 0
        self.ordered = msg.ordered
        self.domain = msg.domain
        self.seq = msg.seq
        self.arrival = cycle
        self.halves = [None, None]
        self.data_bad = False
        self.ready = cycle if msg.op == OP_RELEASE else None  # cycle from which it can be applied
        self.dead = False
        self.ack_dropped = False
        self.stale_pred = None
        self.refused = False  # True, False or None when the model cannot tell

    @property
    def data(self):
        return line_from_halves(self.halves)

    def __str__(self):
        text = f"{op_name(self.op)} of agent {self.agent} txn={self.txn} line={self.line:#x}"
        if self.op == OP_WR_LINE:
            text += f" dom={self.domain} seq={self.seq} ord={int(self.ordered)} mask={self.mask:#x}"
        return text + f" (cycle {self.arrival})"


class MemRead:
    def __init__(self, index, cycle, arid, line, snapshot):
        self.index = index
        self.cycle = cycle
        self.arid = arid
        self.line = line
        self.snapshot = snapshot
        self.halves = [None, None]
        self.dpar = [None, None]
        self.resp = [None, None]
        self.first = None  # cycle of the first beat
        self.done = None  # cycle of the second beat


class MemWrite:
    def __init__(self, index, cycle, line):
        self.index = index
        self.cycle = cycle
        self.line = line
        self.mask = None
        self.data = None
        self.b_cycle = None
        self.rels = set()


# One hypothesis about the home's state for one line. Every field is immutable.
State = namedtuple("State", [
    "owner",  # agent or NOBODY
    "sharers",  # frozenset of agents
    "version",  # index into the line's versions
    "started",  # per agent: requests of the line taken from its arrival order
    "applied",  # per agent: release-class messages of the line applied or discarded
    "active",  # Active or None
    "answerable",  # frozenset of (request id, memory read index or -1): decided, answer not yet seen
    "memq",  # release ids in application order, applied with a memory write not yet on AW
    "written",  # frozenset of (release id, memory write index)
    "status",  # frozenset of (release id, err) of write-lines applied and not yet acknowledged
])

Active = namedtuple("Active", [
    "req",  # request id, or -1 for an eviction
    "phase",  # "h5", "run" or "dying"
    "todo",  # agents still to snoop
    "waiting",  # agents snooped and not yet answered
    "returned",  # agents whose copy goes: RETURNED, or any answer from an agent that is not the owner
    "owner_wait",  # agent whose release-class message is awaited, or NOBODY
    "ar",  # memory read index, or -1
    "base",  # read-once of the owner: the version when decided, which its data may still show; else -1
])


class LineModel:
    """All hypotheses about one line that agree with everything seen so far."""

    def __init__(self, home, line, content):
        self.home = home
        self.line = line
        self.versions = [content]
        self.version_of = {}  # (base version, release id) -> version
        n = home.num_agents
        self.reqs = [[] for _ in range(n)]  # request ids per agent, arrival order
        self.rels = [[] for _ in range(n)]
        self.states = {State(NOBODY, frozenset(), 0, (0,) * n, (0,) * n, None, frozenset(), (), frozenset(),
                             frozenset())}
        self.history = deque(maxlen=HISTORY)
        self.broken = False
        self._certain = None
        self.open_reqs = 0  # requests arrived and neither answered nor ended by a link-down

    # QUERIES
    def owners(self):
        return {s.owner for s in self.states}

    def holders_certain(self):
        if self._certain is None or self._certain[0] is not self.states:
            sets = [self._holders(s) for s in self.states]
            self._certain = (self.states, set.intersection(*sets) if sets else set())
        return self._certain[1]

    def holders_possible(self):
        found = set()
        for s in self.states:
            found |= self._holders(s)
        return found

    def may_hold_way(self):
        """The line may have a filter entry: it has holders, or a request of it may be in progress."""
        return self.open_reqs > 0 or any(self._holders(s) or s.active is not None for s in self.states)

    def busy(self):
        return any(s.active is not None for s in self.states)

    @staticmethod
    def _holders(s):
        found = set(s.sharers)
        if s.owner != NOBODY:
            found.add(s.owner)
        return found

    def describe(self):
        lines = [f"line {self.line:#x}, {len(self.states)} hypotheses"]
        for s in list(self.states)[:4]:
            act = None
            if s.active:
                a = s.active
                who = "eviction" if a.req < 0 else str(self.home.reqs[a.req])
                act = (f"{who} phase={a.phase} todo={sorted(a.todo)} waiting={sorted(a.waiting)} "
                       f"returned={sorted(a.returned)} owner_wait={a.owner_wait} ar={a.ar}")
            lines.append(f"  owner={s.owner} sharers={sorted(s.sharers)} version={s.version} started={s.started} "
                         f"applied={s.applied} active={act} answerable={sorted(s.answerable)} memq={s.memq}")
        lines.append("  recent events:")
        lines += [f"    {event}" for event in self.history]
        return "\n".join(lines)

    # INTERNAL STEPS
    def _version(self, base, rel):
        key = (base, rel.id)
        if key not in self.version_of:
            self.versions.append(merge_bytes(self.versions[base], rel.data, rel.mask))
            self.version_of[key] = len(self.versions) - 1
        return self.version_of[key]

    def _next_rel(self, s, agent):
        index = s.applied[agent]
        if index >= len(self.rels[agent]):
            return None
        return self.home.rels[self.rels[agent][index]]

    def _apply(self, s, agent, refused=None):
        """Applies the agent's next release-class message of this line. Returns the new states."""
        rel = self._next_rel(s, agent)
        applied = s.applied[:agent] + (s.applied[agent] + 1,) + s.applied[agent + 1:]
        owner, version, memq, status = s.owner, s.version, s.memq, s.status
        stale = owner != agent
        results = []
        choices = [rel.refused] if rel.refused is not None else [False, True]
        if refused is not None:
            choices = [refused]
        for refuse in choices:
            owner, version, memq, status = s.owner, s.version, s.memq, s.status
            if not stale:
                owner = NOBODY
            err = False
            if rel.op == OP_WR_LINE:
                err = stale or rel.data_bad or refuse
                if not err and rel.mask:
                    version = self._version(s.version, rel)
                    memq = memq + (rel.id,)
                if not rel.ack_dropped:
                    status = status | {(rel.id, err)}
            active = s.active
            if active is not None and active.phase == "h5" and owner != self.home.reqs[active.req].agent:
                active = self._decide(s._replace(owner=owner), active.req)
            results.append(s._replace(owner=owner, version=version, applied=applied, memq=memq, status=status,
                                      active=active))
            if rel.op != OP_WR_LINE:
                break
        return results

    def _discard(self, s, agent):
        applied = s.applied[:agent] + (s.applied[agent] + 1,) + s.applied[agent + 1:]
        return s._replace(applied=applied)

    def _decide(self, s, req_id):
        req = self.home.reqs[req_id]
        a = req.agent
        if req.op != OP_RD_ONCE and s.owner == a:
            return Active(req_id, "h5", frozenset(), frozenset(), frozenset(), NOBODY, -1, -1)
        if req.op in (OP_RD_ONCE, OP_RD_SHARED):
            todo = {s.owner} if s.owner not in (NOBODY, a) else set()
        else:
            todo = (set(s.sharers) | {s.owner}) - {a, NOBODY}
        # A read-once of the owner waits for nothing, so its own write-line may land before or after it.
        base = s.version if req.op == OP_RD_ONCE and s.owner == a else -1
        return Active(req_id, "run", frozenset(todo), frozenset(), frozenset(), NOBODY, -1, base)

    def _can_finish(self, s):
        act = s.active
        if act is None or act.phase == "h5":
            return False
        if act.todo or act.waiting or (act.owner_wait != NOBODY and s.owner == act.owner_wait):
            return False
        if act.phase == "dying":
            # A decided request of a link that went down still snoops, collects the answers and ends.
            return True
        if act.req >= 0 and self.home.reqs[act.req].op in READ_OPS:
            # Data may be passed on from the first R beat, so the read counts as answered from then.
            return act.ar >= 0 and self.home.reads[act.ar].first is not None
        return True

    def _finish(self, s):
        act = s.active
        owner, sharers = s.owner, set(s.sharers) - set(act.returned)
        if owner in act.returned:
            owner = NOBODY
        answerable = s.answerable
        if act.req < 0:
            owner, sharers = NOBODY, set()
        elif act.phase == "dying":
            if self.home.reqs[act.req].op in OWNING_OPS:
                sharers = set()
        else:
            req = self.home.reqs[act.req]
            if req.op == OP_RD_SHARED:
                sharers.add(req.agent)
            elif req.op in OWNING_OPS:
                owner, sharers = req.agent, set()
            answerable = answerable | {(act.req, act.ar)}
        return s._replace(owner=owner, sharers=frozenset(sharers), active=None, answerable=answerable)

    def _steps(self, s):
        n = self.home.num_agents
        for agent in range(n):
            rel = self._next_rel(s, agent)
            if rel is not None and rel.ready is not None and not rel.dead:
                yield from self._apply(s, agent)
        if s.active is None:
            for agent in range(n):
                index = s.started[agent]
                if index < len(self.reqs[agent]):
                    req_id = self.reqs[agent][index]
                    started = s.started[:agent] + (index + 1,) + s.started[agent + 1:]
                    if self.home.reqs[req_id].dead:
                        # A request of a link that went down, not yet decided, ends when its turn comes.
                        yield s._replace(started=started)
                    else:
                        yield s._replace(started=started, active=self._decide(s, req_id))
            holders = self._holders(s)
            if holders and self.home.evict_allowed(self.line):
                yield s._replace(active=Active(-1, "run", frozenset(holders), frozenset(), frozenset(), NOBODY, -1, -1))
        elif self._can_finish(s):
            yield self._finish(s)

    def _closure(self, states):
        seen = set(states)
        frontier = list(states)
        while frontier:
            s = frontier.pop()
            for t in self._steps(s):
                if t not in seen:
                    seen.add(t)
                    frontier.append(t)
                    if len(seen) > STATE_LIMIT:
                        raise ModelLimit(f"more than {STATE_LIMIT} hypotheses")
        return seen

    # OBSERVATIONS
    def observe(self, cycle, text, consume, rule=""):
        """consume(state) yields the states after the event. False when no hypothesis explains it."""
        self.history.append(f"cycle {cycle}: {text}")
        if self.broken:
            return True
        try:
            closure = self._closure(self.states)
        except ModelLimit as limit:
            self.broken = True
            self.home.error(cycle, f"model limit on line {self.line:#x}: {limit}; the line is no longer checked")
            return True
        after = set()
        for s in closure:
            after.update(consume(s))
        if not after:
            why = f" ({rule})" if rule else ""
            self.home.error(cycle, f"{text} is not allowed on line {self.line:#x}{why}\n{self.describe()}")
            self.broken = True
            return False
        self.states = after
        return True

    def settle(self, cycle):
        """Keeps every internal step that may have happened by now among the hypotheses."""
        if self.broken:
            return
        try:
            self.states = self._closure(self.states)
        except ModelLimit as limit:
            self.broken = True
            self.home.error(cycle, f"model limit on line {self.line:#x}: {limit}; the line is no longer checked")

    def forced(self, states):
        """States after every internal step that is certain to happen eventually."""
        return self._closure(states)


class HnModel:
    """Reference model of the home node, driven by the events seen at its pins.

    Every input event (a flit or beat that an agent sent, a memory response) and every output event
    (a flit toward an agent, a memory request) is passed in cycle order, outputs of a cycle before its
    inputs. The model keeps, per line, every state the home may be in given what was seen, so orders
    that the specification leaves free are all accepted. Whatever the home does that no hypothesis
    explains is an error.
    """

    def __init__(self, num_agents, initial):
        self.num_agents = num_agents
        self.initial = initial  # line -> bytes of memory before any write
        self.errors = []
        self.lines = {}
        self.set_lines = {}
        self.reqs = {}
        self.rels = {}
        self.reads = []
        self.writes = []
        self.next_id = 0
        self.open = {}  # (agent, txn) -> request id
        self.ack_queue = [deque() for _ in range(num_agents)]
        self.unpaired_rels = [deque() for _ in range(num_agents)]
        self.unpaired_beats = [deque() for _ in range(num_agents)]
        self.refusal = [dict() for _ in range(num_agents)]  # domain -> True, or None when unsure
        self.snoops = {}  # (agent, tag) -> line
        self.read_by_id = {}
        self.agent_write_order = [deque() for _ in range(num_agents)]
        self.stats = {"evictions": 0, "snoops": 0, "grants": 0, "reads": 0, "acks": 0, "err_acks": 0}

    # UTILITIES
    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: {text}")

    def line(self, line):
        if line not in self.lines:
            self.lines[line] = LineModel(self, line, self.initial(line))
            self.set_lines.setdefault(set_of(line), set()).add(line)
        return self.lines[line]

    def evict_allowed(self, line):
        """A victim is taken only for a request of another line whose set has every way in use."""
        index = set_of(line)
        members = self.set_lines.get(index, ())
        if len(members) <= NUM_WAYS:
            return False
        holding = {other for other in members if self.lines[other].may_hold_way()}
        wanting = {self.reqs[r].line for r in self.open.values()
                   if self.reqs[r].op != OP_RD_ONCE and set_of(self.reqs[r].line) == index}
        return any(len(holding - {other}) >= NUM_WAYS for other in wanting - {line})

    def _new_id(self):
        self.next_id += 1
        return self.next_id

    # INPUTS FROM AGENTS
    def req(self, cycle, agent, msg):
        if msg.op in (OP_WR_LINE, OP_RELEASE):
            self._release_class(cycle, agent, msg)
            return
        if msg.op not in (OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE, OP_GET_OWN):
            self.error(cycle, f"agent {agent} sent {describe(msg)}, which the model does not cover")
            return
        if (agent, msg.txn) in self.open:
            self.error(cycle, f"testbench: agent {agent} reused txn {msg.txn} while it was outstanding")
            return
        req = Req(self._new_id(), agent, msg, cycle)
        self.reqs[req.id] = req
        self.open[(agent, msg.txn)] = req.id
        model = self.line(req.line)
        model.reqs[agent].append(req.id)
        model.open_reqs += 1
        model.history.append(f"cycle {cycle}: arrives {req}")

    def _release_class(self, cycle, agent, msg):
        rel = Rel(self._new_id(), agent, msg, cycle)
        self.rels[rel.id] = rel
        model = self.line(rel.line)
        owners = model.owners()
        wants = any(self.reqs[r].op in OWNING_OPS and not self.reqs[r].answered and not self.reqs[r].dead
                    for r in model.reqs[agent])
        if owners == {agent}:
            rel.stale_pred = False
        elif agent not in owners and not wants:
            rel.stale_pred = True
        model.rels[agent].append(rel.id)
        model.history.append(f"cycle {cycle}: arrives {rel}")
        if rel.op == OP_WR_LINE:
            self.ack_queue[agent].append(rel.id)
            self.unpaired_rels[agent].append(rel.id)
            self._pair(cycle, agent)

    def dati(self, cycle, agent, txn, beat, err, half, dpar_ok):
        self.unpaired_beats[agent].append((beat, half, dpar_ok, cycle))
        self._pair(cycle, agent)

    def _pair(self, cycle, agent):
        beats, rels = self.unpaired_beats[agent], self.unpaired_rels[agent]
        while rels and len(beats) >= 2:
            rel = self.rels[rels.popleft()]
            for _ in range(2):
                beat, half, dpar_ok, _ = beats.popleft()
                if rel.halves[beat] is not None:
                    self.error(cycle, f"testbench: agent {agent} sent beat {beat} twice for {rel}")
                rel.halves[beat] = half
                rel.data_bad |= not dpar_ok
            if None in rel.halves:
                rel.halves = [h if h is not None else 0 for h in rel.halves]
            rel.ready = cycle
            self._refusal(rel)

    def _refusal(self, rel):
        """H11: which ordered write-lines the home refuses, in the agent's application order."""
        if not rel.ordered:
            rel.refused = False
            return
        table = self.refusal[rel.agent]
        rel.refused = table.get(rel.domain, False)
        if rel.stale_pred is None and not rel.data_bad and rel.refused is False:
            err = None
        else:
            err = bool(rel.stale_pred) or rel.data_bad or rel.refused
        if err is None and table.get(rel.domain) is not True:
            table[rel.domain] = None
        elif err:
            table[rel.domain] = True

    def srsp(self, cycle, agent, msg):
        key = (agent, msg.txn)
        if key not in self.snoops:
            self.error(cycle, f"testbench: agent {agent} answered snoop tag {msg.txn}, which is not outstanding")
            return
        line = self.snoops.pop(key)
        if msg.line != line:
            self.error(cycle, f"testbench: agent {agent} answered tag {msg.txn} for {msg.line:#x}, snooped {line:#x}")
        pending = msg.pending
        model = self.line(line)

        def consume(s):
            act = s.active
            if act is None or agent not in act.waiting:
                return
            waiting = act.waiting - {agent}
            returned, owner_wait = act.returned, act.owner_wait
            if pending and s.owner == agent:
                owner_wait = agent
            else:
                # A snooped sharer is removed on either answer.
                returned = returned | {agent}
            yield s._replace(active=act._replace(waiting=waiting, returned=returned, owner_wait=owner_wait))

        model.observe(cycle, f"SRSP from agent {agent} {'PENDING' if pending else 'RETURNED'} tag {msg.txn}",
                      consume)

    # OUTPUTS TOWARD AGENTS
    def snp(self, cycle, agent, msg):
        key = (agent, msg.txn)
        if key in self.snoops:
            self.error(cycle, f"SNP to agent {agent} reuses tag {msg.txn}, still outstanding for "
                              f"{self.snoops[key]:#x}")
        self.snoops[key] = msg.line
        self.stats["snoops"] += 1
        model = self.line(msg.line)
        evicts = []

        def consume(s):
            act = s.active
            if act is None or agent not in act.todo:
                return
            if act.req < 0:
                evicts.append(True)
            yield s._replace(active=act._replace(todo=act.todo - {agent}, waiting=act.waiting | {agent}))

        model.observe(cycle, f"SNP to agent {agent} tag {msg.txn}", consume,
                      "a snoop that no outcome of the table or eviction calls for, or one sent twice (H1, H2)")
        if evicts and all(s.active is not None and s.active.req < 0 for s in model.states):
            self.stats["evictions"] += 1

    def rsp(self, cycle, agent, msg):
        if msg.op == OP_GRANT:
            self._grant(cycle, agent, msg)
        elif msg.op == OP_WR_ACK:
            self._write_ack(cycle, agent, msg)
        else:
            self.error(cycle, f"RSP to agent {agent} carries {describe(msg)}")

    def _answer_req(self, cycle, agent, txn, ops, what):
        req_id = self.open.get((agent, txn))
        if req_id is None:
            self.error(cycle, f"{what} to agent {agent} txn={txn} answers no outstanding request")
            return None
        req = self.reqs[req_id]
        if req.op not in ops:
            self.error(cycle, f"{what} to agent {agent} txn={txn} answers {req}")
            return None
        return req

    def _grant(self, cycle, agent, msg):
        req = self._answer_req(cycle, agent, msg.txn, (OP_GET_OWN,), "grant")
        if req is None:
            return
        if msg.err:
            self.error(cycle, f"grant with error status for {req}, which is inside the served range")
        if msg.line != req.line:
            self.error(cycle, f"grant for {req} carries line {msg.line:#x}")
        del self.open[(agent, msg.txn)]
        req.answered = cycle
        self.line(req.line).open_reqs -= 1
        self.stats["grants"] += 1

        def consume(s):
            if (req.id, -1) in s.answerable:
                yield s._replace(answerable=s.answerable - {(req.id, -1)})

        self.line(req.line).observe(cycle, f"grant to agent {agent} txn={msg.txn}", consume,
                                   "a grant before every snoop was answered and every wait ended (H1 to H3, H5)")

    def dato(self, cycle, agent, txn, beat, err, half, dpar):
        req_id = self.open.get((agent, txn))
        if req_id is None:
            self.error(cycle, f"DAT out beat {beat} to agent {agent} txn={txn} answers no outstanding request")
            return
        req = self.reqs[req_id]
        if req.op not in READ_OPS:
            self.error(cycle, f"DAT out to agent {agent} txn={txn} answers {req}")
            return
        if beat in req.beats:
            self.error(cycle, f"DAT out beat {beat} sent twice for {req}")
            return
        if not req.beats and beat != 0:
            self.error(cycle, f"DAT out beat 1 ahead of beat 0 for {req}")
        req.beats[beat] = (half, dpar, err)
        model = self.line(req.line)
        if len(req.beats) == 1:
            req.answered = cycle
            model.open_reqs -= 1
            choices = req.ar_choices

            def consume(s):
                for key in s.answerable:
                    if key[0] != req.id or key[1] < 0:
                        continue
                    if self._read_matches(self.reads[key[1]], beat, half, dpar, err):
                        choices.add(key[1])
                        yield s._replace(answerable=s.answerable - {key})

            model.observe(cycle, f"DAT out beat {beat} to agent {agent} txn={txn}", consume,
                          "read data before the snoops and waits ended, or not the data of its memory read")
        else:
            del self.open[(agent, txn)]
            self.stats["reads"] += 1
            if not model.broken and not any(self._read_matches(self.reads[i], beat, half, dpar, err)
                                            for i in req.ar_choices):
                self.error(cycle, f"DAT out beat {beat} for {req} differs from the memory data it was read with")

    @staticmethod
    def _read_matches(read, beat, half, dpar, err):
        if read.halves[beat] is None:
            return False
        return read.halves[beat] == half and read.dpar[beat] == dpar and (read.resp[beat] != RESP_OKAY) == err

    def _write_ack(self, cycle, agent, msg):
        queue = self.ack_queue[agent]
        if not queue:
            self.error(cycle, f"write-ack to agent {agent} txn={msg.txn} with no write-line awaiting one")
            return
        rel = self.rels[queue.popleft()]
        if (msg.txn, msg.domain, msg.seq) != (rel.txn, rel.domain, rel.seq):
            self.error(cycle, f"write-ack to agent {agent} {describe(msg)} is out of order: the oldest write-line "
                              f"awaiting one is {rel} (H9)")
            return
        if msg.line != rel.line:
            self.error(cycle, f"write-ack for {rel} carries line {msg.line:#x}, not its write-line's")
        self.stats["acks"] += 1
        self.stats["err_acks"] += int(msg.err)
        err = msg.err
        writes = self.writes

        def consume(s):
            if (rel.id, err) not in s.status:
                return
            if not err and rel.mask:
                if not any(key[0] == rel.id and writes[key[1]].b_cycle is not None
                           and writes[key[1]].b_cycle < cycle for key in s.written):
                    return
                written = frozenset(key for key in s.written if key[0] != rel.id)
                yield s._replace(status=s.status - {(rel.id, err)}, written=written)
            else:
                yield s._replace(status=s.status - {(rel.id, err)})

        kind = "error write-ack" if err else "write-ack"
        self.line(rel.line).observe(cycle, f"{kind} to agent {agent} for {rel}", consume,
                                   "error status as H4, H10 and H11 give it, and OK only after the memory write's "
                                   "response")

    # MEMORY PORT
    def mem_ar(self, cycle, arid, line, snapshot):
        if arid in self.read_by_id:
            self.error(cycle, f"AR with ARID {arid} while the read {self.read_by_id[arid].line:#x} of that ID is "
                              f"still open")
        read = MemRead(len(self.reads), cycle, arid, line, snapshot)
        self.reads.append(read)
        self.read_by_id[arid] = read
        model = self.line(line)

        def consume(s):
            act = s.active
            if act is None or act.req < 0 or act.ar >= 0:
                return
            if self.reqs[act.req].op not in READ_OPS or act.phase == "h5":
                return
            if act.phase == "run":
                if act.todo or act.waiting or (act.owner_wait != NOBODY and s.owner == act.owner_wait):
                    return
                if snapshot != model.versions[s.version] and (act.base < 0 or snapshot != model.versions[act.base]):
                    return
            yield s._replace(active=act._replace(ar=read.index))

        model.observe(cycle, f"AR {line:#x} ARID {arid}", consume,
                      "a memory read before its snoops and waits ended, or ahead of the response of a write "
                      "applied before it")

    def mem_r(self, cycle, arid, beat, half, dpar, resp, last):
        read = self.read_by_id.get(arid)
        if read is None:
            self.error(cycle, f"testbench: R beat for ARID {arid} with no open read")
            return
        read.halves[beat] = half
        read.dpar[beat] = dpar
        read.resp[beat] = resp
        if read.first is None:
            read.first = cycle
        if last:
            read.done = cycle
            del self.read_by_id[arid]

    def mem_aw(self, cycle, index, line):
        write = MemWrite(index, cycle, line)
        self.writes.append(write)
        model = self.line(line)

        def consume(s):
            if not s.memq:
                return
            rel_id = s.memq[0]
            write.rels.add(rel_id)
            yield s._replace(memq=s.memq[1:], written=s.written | {(rel_id, index)})

        model.observe(cycle, f"AW {line:#x} (memory write {index})", consume,
                      "a memory write with no write-line of the owner applied (H4, H10, H11)")
        if len(write.rels) == 1:
            rel = self.rels[next(iter(write.rels))]
            order = self.agent_write_order[rel.agent]
            if order and order[-1] > rel.id:
                self.error(cycle, f"memory write of {rel} issued after that of a later write-line of agent "
                                  f"{rel.agent}: writes must leave in application order")
            order.append(rel.id)

    def mem_w(self, cycle, index, mask, data):
        write = self.writes[index]
        write.mask, write.data = mask, data
        zero = bytes(LINE_BYTES)

        def matches(rel):
            return rel.mask == mask and merge_bytes(zero, data, mask) == merge_bytes(zero, rel.data, mask)

        def consume(s):
            if any(key[1] == index and matches(self.rels[key[0]]) for key in s.written):
                yield s

        rels = " or ".join(str(self.rels[r]) for r in sorted(write.rels)) or "no write-line"
        self.line(write.line).observe(cycle, f"W data of memory write {index} (strobes {mask:#x}), expected the bytes "
                                             f"and mask of {rels}", consume)

    def mem_b(self, cycle, index, resp):
        self.writes[index].b_cycle = cycle

    # LINKS AND RESET
    def link_down(self, cycle, agent):
        # A request decided while the link was up runs on as a dying one (step 3 under Link-down), so
        # its line takes the steps that may have come before the fall ahead of the request ending.
        for key in [k for k in self.open if k[0] == agent]:
            self.lines[self.reqs[self.open[key]].line].settle(cycle)
        for key in [k for k in self.open if k[0] == agent]:
            req = self.reqs[self.open.pop(key)]
            req.dead = True
            self.lines[req.line].open_reqs -= 1
        for rel_id in self.unpaired_rels[agent]:
            self.rels[rel_id].dead = True
        self.unpaired_rels[agent].clear()
        self.unpaired_beats[agent].clear()
        for rel_id in self.ack_queue[agent]:
            self.rels[rel_id].ack_dropped = True
        dropped = set(self.ack_queue[agent])
        self.ack_queue[agent].clear()
        self.refusal[agent].clear()
        for key in [k for k in self.snoops if k[0] == agent]:
            del self.snoops[key]
        for model in self.lines.values():
            self._line_down(cycle, model, agent, dropped)

    def _line_down(self, cycle, model, agent, dropped):
        n_reqs = len(model.reqs[agent])
        n_rels = len(model.rels[agent])

        def consume(s):
            # Each release-class message not yet applied may have been applied before the link fell.
            outcomes = [s]
            frontier = [s]
            while frontier:
                t = frontier.pop()
                rel = model._next_rel(t, agent)
                if rel is None or rel.ready is None or rel.dead:
                    continue
                for u in model._apply(t, agent):
                    outcomes.append(u)
                    frontier.append(u)
            for t in outcomes:
                while t.applied[agent] < n_rels:
                    t = model._discard(t, agent)
                status = frozenset(item for item in t.status if item[0] not in dropped)
                owner = NOBODY if t.owner == agent else t.owner
                sharers = t.sharers - {agent}
                started = t.started[:agent] + (max(n_reqs, t.started[agent]),) + t.started[agent + 1:]
                answerable = frozenset(k for k in t.answerable if self.reqs[k[0]].agent != agent)
                act = t.active
                if act is not None:
                    if act.req >= 0 and self.reqs[act.req].agent == agent:
                        act = act._replace(phase="dying")
                    else:
                        returned = act.returned | (act.waiting & {agent})
                        act = act._replace(todo=act.todo - {agent}, waiting=act.waiting - {agent}, returned=returned,
                                           owner_wait=NOBODY if act.owner_wait == agent else act.owner_wait)
                yield t._replace(owner=owner, sharers=sharers, started=started, answerable=answerable, status=status,
                                 active=act)

        model.observe(cycle, f"link of agent {agent} down", consume)

    def home_reset(self, cycle, content):
        """The home lost every transaction. content(line) gives memory as it now stands."""
        for req_id in self.open.values():
            self.reqs[req_id].dead = True
        self.open.clear()
        self.snoops.clear()
        self.read_by_id.clear()
        self.reads.clear()
        self.writes.clear()
        for agent in range(self.num_agents):
            self.ack_queue[agent].clear()
            self.unpaired_rels[agent].clear()
            self.unpaired_beats[agent].clear()
            self.refusal[agent].clear()
            self.agent_write_order[agent].clear()
        self.initial = content
        self.lines.clear()
        self.set_lines.clear()

    # END OF TEST
    def final(self, cycle, content):
        """Everything answered, every write-line acknowledged and memory as the model expects."""
        for key, req_id in self.open.items():
            self.error(cycle, f"{self.reqs[req_id]} never answered")
        for agent in range(self.num_agents):
            for rel_id in self.ack_queue[agent]:
                self.error(cycle, f"{self.rels[rel_id]} never acknowledged")
            if self.unpaired_rels[agent] or self.unpaired_beats[agent]:
                self.error(cycle, f"testbench: agent {agent} left write-lines or beats unpaired")
        for read in self.read_by_id.values():
            self.error(cycle, f"memory read of {read.line:#x} ARID {read.arid} never completed")
        for write in self.writes:
            if write.data is None or write.b_cycle is None:
                self.error(cycle, f"memory write {write.index} of {write.line:#x} never completed")
        for line, model in sorted(self.lines.items()):
            if model.broken:
                continue
            try:
                states = model.forced(model.states)
            except ModelLimit as limit:
                self.error(cycle, f"model limit on line {line:#x} at the end: {limit}")
                continue
            done = [s for s in states if s.active is None and not s.answerable and not s.memq and not s.status
                    and all(s.started[a] == len(model.reqs[a]) for a in range(self.num_agents))
                    and all(s.applied[a] == len(model.rels[a]) for a in range(self.num_agents))]
            if not done:
                self.error(cycle, f"line {line:#x} has work left at the end\n{model.describe()}")
                continue
            if not any(content(line) == model.versions[s.version] for s in done):
                self.error(cycle, f"memory holds the wrong bytes for line {line:#x} at the end\n{model.describe()}")

    # CHECKS ON AGENT STATE
    def check_copies(self, cycle, copies):
        """copies: agent -> {line: "S" or "M"}. Every copy is recorded at the home."""
        for agent, held in copies.items():
            for line, state in held.items():
                model = self.lines.get(line)
                if model is None or model.broken:
                    if model is None:
                        self.error(cycle, f"agent {agent} holds {line:#x} ({state}), which the home never served")
                    continue
                if agent not in model.holders_certain():
                    self.error(cycle, f"agent {agent} holds {line:#x} ({state}), which the home does not record for "
                                      f"it in every state consistent with the pins\n{model.describe()}")
                    model.broken = True


def check_single_writer(cycle, copies, errors):
    """At most one agent holds a line owned, and then nobody else holds it."""
    holders = {}
    for agent, held in copies.items():
        for line, state in held.items():
            holders.setdefault(line, []).append((agent, state))
    for line, found in holders.items():
        owners = [agent for agent, state in found if state == "M"]
        if owners and len(found) > 1:
            errors.append(f"cycle {cycle}: line {line:#x} held by {found}: one writer or many readers")


