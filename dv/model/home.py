import hashlib
import heapq
import random
from collections import deque
from dataclasses import dataclass

from dv.model.flit import (
    FULL_MASK,
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_NAMES,
    OP_RD_DATA,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    Msg,
    line_of,
    merge_bytes,
)

BRIDGE = 0
NUM_AGENTS = 16
NUM_TAGS = 256

# Pools that the home grants to the bridge, and the channels toward each agent
POOLS = ("acq", "rel", "dato", "srsp")
OUT_CHANNELS = ("snp", "rsp", "dati")


@dataclass
class WriteRecord:
    """One write-line as the home handled it.

    status is "applied" (merged into memory), "stale" (sender was not the owner, discarded),
    "failed" (answered with an injected error, not merged), "poisoned" (data parity error seen on
    arrival, not merged) or "refused" (its ordered domain was refused earlier, not merged).
    """

    cycle: int
    agent: int
    line: int
    mask: int
    data: bytes
    domain: int
    seq: int
    ordered: bool
    txn: int
    status: str = "applied"


class Txn:
    def __init__(self, agent, msg, arrival):
        self.agent = agent
        self.msg = msg
        self.arrival = arrival
        self.started = False
        self.snoops = {}  # agent -> tag
        self.owners_snooped = {}  # agent -> it was the owner when snooped
        self.wait_release = set()
        self.cancelled = False


class Line:
    def __init__(self):
        self.owner = None
        self.sharers = set()
        self.queues = {}  # agent -> deque of Txn
        self.active = None
        self.last_served = NUM_AGENTS - 1


class Port:
    """Home-side state of one agent: messages in flight both ways and the bridge's credit loop."""

    def __init__(self):
        self.inbound = {"acq": deque(), "rel": deque(), "dat": deque(), "srsp": deque()}
        self.outbox = {channel: deque() for channel in OUT_CHANNELS}
        self.beats = deque()  # data beats not yet paired
        self.credit_due = {pool: [] for pool in POOLS}
        self.free_tags = deque(range(NUM_TAGS))
        self.snoops = {}  # tag -> line


class HomeModel:
    """Home node of the coherent fabric: memory, full-map directory and per-line serialization.

    Agent 0 is the bridge and reaches the home through the fabric agent, which turns pins into
    send()/receive_beat() calls and drains outbox messages under the bridge's credits. CPU models
    use the same calls without credits. Call tick(cycle) once per cycle after feeding the inputs
    of that cycle. Latencies: a message from an agent reaches the home after to_latency cycles,
    grants, write-acks and read data reach the agent after from_latency cycles and snoops after
    snoop_latency, so an uncontended round trip is round_trip cycles and snoops can overtake
    grants. jitter adds up to that many random cycles to each grant, read data and snoop.
    """

    def __init__(
        self,
        seed=1,
        round_trip=60,
        credit_loop=60,
        snoop_latency=4,
        req_credits=32,
        rel_credits=None,
        dato_credits=64,
        srsp_credits=16,
        crd_stall=0.0,
        jitter=0,
        to_latency=None,
    ):
        rel_credits = req_credits if rel_credits is None else rel_credits
        if max(req_credits, rel_credits, dato_credits, srsp_credits) > 64:
            raise ValueError("a bridge credit pool counts to 64")
        self.seed = seed
        self.rng = random.Random(seed)
        self.to_latency = round_trip // 2 if to_latency is None else to_latency
        self.from_latency = round_trip - self.to_latency
        self.snoop_latency = snoop_latency
        self.credit_loop = credit_loop
        self.grants = {"acq": req_credits, "rel": rel_credits, "dato": dato_credits, "srsp": srsp_credits}
        self.crd_stall = crd_stall
        self.jitter = jitter
        self.now = 0

        self.memory = {}
        self.lines = {}
        self.busy_lines = set()
        self.ports = [Port() for _ in range(NUM_AGENTS)]

        self.log = []  # WriteRecord per write-line
        self.on_write = []  # callbacks taking a WriteRecord
        self.events = []  # (cycle, text) for debug
        self.errors = []  # protocol violations by an agent
        self.stale = 0
        self.stats = {"grants": 0, "snoops": 0, "read_data": 0, "write_acks": 0, "releases": 0}
        self.failures = []  # (op, line or None, agent)
        self.delays = []  # (op, line, agent, cycles)
        self.deferred = []  # (cycle, agent, channel, msg) held back by delay_next
        self.swap_armed = set()
        self.swap_held = {}  # agent -> write-ack waiting to follow the next one
        self.ack_hold = {}  # agent -> write-acks kept back by hold_write_acks, in order
        self.refusing = set()  # (agent, domain) of ordered domains refused until the agent's link drops
        self.trace = False

    # MEMORY
    def default_line(self, line):
        key = self.seed.to_bytes(8, "little") + line.to_bytes(8, "little")
        return hashlib.blake2b(key, digest_size=LINE_BYTES).digest()

    def read_line(self, addr):
        line = line_of(addr)
        return self.memory.get(line) or self.default_line(line)

    def write_line(self, addr, data, mask=FULL_MASK):
        line = line_of(addr)
        self.memory[line] = merge_bytes(self.read_line(line), data, mask)

    # DIRECTORY QUERIES
    def line_state(self, addr):
        return self.lines.setdefault(line_of(addr), Line())

    def owner(self, addr):
        line = self.lines.get(line_of(addr))
        return None if line is None else line.owner

    def owned_lines(self, agent=BRIDGE):
        return sorted(addr for addr, line in self.lines.items() if line.owner == agent)

    def pending(self, agent=BRIDGE):
        """Transactions of an agent still open at the home, and snoops it has not answered."""
        open_txns = []
        for addr, line in self.lines.items():
            if line.active is not None and line.active.agent == agent and not line.active.cancelled:
                open_txns.append((addr, line.active.msg))
            for txn in line.queues.get(agent, ()):
                open_txns.append((addr, txn.msg))
        port = self.ports[agent]
        waiting = [entry[1] for entry in port.inbound["rel"]]
        return {"txns": open_txns, "snoops": dict(port.snoops), "release": waiting}

    def refused_domains(self, agent=BRIDGE):
        return sorted(domain for source, domain in self.refusing if source == agent)

    def idle(self, agent=BRIDGE):
        pend = self.pending(agent)
        port = self.ports[agent]
        return not (
            pend["txns"] or pend["snoops"] or pend["release"] or port.beats
            or any(port.inbound[name] for name in port.inbound)
            or any(entry[1] == agent for entry in self.deferred)
            or any(port.outbox[name] for name in port.outbox)
            or bool(self.ack_hold.get(agent))
        )

    # ERROR INJECTION
    def fail_next(self, op, line=None, agent=BRIDGE):
        """Answer the next grant, write-ack or read data (op) to agent, on line if given, with err."""
        if op not in (OP_GRANT, OP_WR_ACK, OP_RD_DATA):
            raise ValueError("fail_next takes OP_GRANT, OP_WR_ACK or OP_RD_DATA")
        self.failures.append((op, None if line is None else line_of(line), agent))

    def swap_next_acks(self, agent=BRIDGE):
        """Break H9 once: the next write-ack to agent is sent after the one that follows it."""
        self.swap_armed.add(agent)

    def hold_write_acks(self, agent=BRIDGE):
        """Keep every later write-ack to agent back, in application order, until released."""
        self.ack_hold.setdefault(agent, [])

    def release_write_acks(self, agent=BRIDGE, count=None, keep_holding=False):
        """Send the first count held write-acks (all if None) and stop holding unless told."""
        held = self.ack_hold.get(agent, [])
        count = len(held) if count is None else count
        for ack in held[:count]:
            self._respond(agent, "rsp", ack)
        del held[:count]
        if not keep_holding:
            self.ack_hold.pop(agent, None)
            for ack in held:
                self._respond(agent, "rsp", ack)

    def held_write_acks(self, agent=BRIDGE):
        return len(self.ack_hold.get(agent, ()))

    def inject_message(self, agent, channel, msg):
        """Send a message the protocol does not ask for, such as a grant to an idle tracker."""
        self.ports[agent].outbox[channel].append((self.now, msg))

    def delay_next(self, op, line, cycles, agent=BRIDGE):
        """Hold the next grant or read data (op) to agent for line back by cycles more."""
        if op not in (OP_GRANT, OP_RD_DATA):
            raise ValueError("delay_next takes OP_GRANT or OP_RD_DATA")
        self.delays.append((op, line_of(line), agent, cycles))

    def _take_delay(self, op, line, agent):
        for entry in self.delays:
            if entry[:3] == (op, line, agent):
                self.delays.remove(entry)
                return entry[3]
        return 0

    def _take_failure(self, op, line, agent):
        for entry in self.failures:
            if entry[0] == op and entry[2] == agent and entry[1] in (None, line):
                self.failures.remove(entry)
                return True
        return False

    # INPUTS FROM AGENTS
    def send(self, agent, msg, cycle):
        """An agent sends a header message at cycle (REQ or SRSP)."""
        arrival = cycle + self.to_latency
        port = self.ports[agent]
        if msg.op == OP_SNP_RSP:
            port.inbound["srsp"].append((arrival, msg, cycle))
        elif msg.op in (OP_WR_LINE, OP_RELEASE):
            port.inbound["rel"].append((arrival, msg, cycle))
        elif msg.op in (OP_RD_ONCE, OP_GET_OWN, OP_RD_SHARED):
            port.inbound["acq"].append((arrival, msg, cycle))
        else:
            self._error(agent, f"unexpected opcode {msg.op} from the agent")

    def receive_beat(self, agent, txn, beat, err, data, cycle, poisoned=False):
        """A DAT out beat (data is the 32-byte half as an int, little-endian).

        poisoned marks a beat whose data parity was wrong on arrival; its write-line is not merged.
        """
        self.ports[agent].inbound["dat"].append((cycle + self.to_latency, (txn, beat, err, data, poisoned), cycle))

    def pop(self, agent, channel, cycle):
        """Next message toward the agent on channel whose latency has passed, or None."""
        box = self.ports[agent].outbox[channel]
        if box and box[0][0] <= cycle:
            return box.popleft()[1]
        return None

    def peek(self, agent, channel, cycle):
        box = self.ports[agent].outbox[channel]
        if box and box[0][0] <= cycle:
            return box[0][1]
        return None

    def credits_due(self, agent, pool, cycle):
        """Number of credits of pool that the home returns to agent at cycle."""
        heap = self.ports[agent].credit_due[pool]
        count = 0
        while heap and heap[0] <= cycle:
            heapq.heappop(heap)
            count += 1
        return count

    def _credit(self, agent, pool, flit_cycle, consumed):
        if agent == BRIDGE:
            heapq.heappush(self.ports[agent].credit_due[pool], max(flit_cycle + self.credit_loop, consumed))

    # LINK
    def link_up(self, agent=BRIDGE):
        port = self.ports[agent]
        for pool in POOLS:
            port.credit_due[pool].clear()
        self.events.append((self.now, f"link up, agent {agent}"))

    def link_down(self, agent=BRIDGE):
        """Drop everything in flight to and from the agent and apply H8."""
        port = self.ports[agent]
        for queue in port.inbound.values():
            queue.clear()
        for queue in port.outbox.values():
            queue.clear()
        port.beats.clear()
        for pool in POOLS:
            port.credit_due[pool].clear()
        self.deferred = [entry for entry in self.deferred if entry[1] != agent]
        self.swap_held.pop(agent, None)
        if agent in self.ack_hold:
            self.ack_hold[agent] = []
        self.refusing = {key for key in self.refusing if key[0] != agent}

        # Outstanding snoops count as RETURNED
        for tag, addr in list(port.snoops.items()):
            line = self.lines[addr]
            if line.active is not None and line.active.snoops.get(agent) == tag:
                del line.active.snoops[agent]
                line.active.wait_release.discard(agent)
                self.busy_lines.add(addr)
        port.snoops.clear()
        port.free_tags = deque(range(NUM_TAGS))

        # Ownership, sharing and requests of the agent
        for addr, line in self.lines.items():
            if line.owner == agent:
                line.owner = None
                self.busy_lines.add(addr)
            line.sharers.discard(agent)
            line.queues.pop(agent, None)
            if line.active is not None:
                line.active.wait_release.discard(agent)
                if line.active.agent == agent:
                    line.active.cancelled = True
                self.busy_lines.add(addr)
        self.events.append((self.now, f"link down, agent {agent}"))

    # CYCLE
    def tick(self, cycle):
        self.now = cycle
        if self.deferred:
            due = [entry for entry in self.deferred if entry[0] <= cycle]
            self.deferred = [entry for entry in self.deferred if entry[0] > cycle]
            for _, agent, channel, msg in due:
                self._respond(agent, channel, msg)
        for agent, port in enumerate(self.ports):
            self._snoop_responses(agent, port, cycle)
            self._data_beats(agent, port, cycle)
            self._release_class(agent, port, cycle)
            self._acquire_class(agent, port, cycle)
        for addr in sorted(self.busy_lines):
            self._advance(addr)

    def _snoop_responses(self, agent, port, cycle):
        queue = port.inbound["srsp"]
        while queue and queue[0][0] <= cycle:
            arrival, msg, flit_cycle = queue.popleft()
            self._credit(agent, "srsp", flit_cycle, arrival)
            addr = port.snoops.pop(msg.txn, None)
            if addr is None:
                self._error(agent, f"snoop-response with unknown tag {msg.txn}")
                continue
            port.free_tags.append(msg.txn)
            if msg.addr != addr:
                self._error(agent, f"snoop-response tag {msg.txn} for {msg.addr:#x}, snoop was for {addr:#x}")
            line = self.lines[addr]
            txn = line.active
            if txn is not None and txn.snoops.get(agent) == msg.txn:
                del txn.snoops[agent]
            line.sharers.discard(agent)
            was_owner = txn is not None and txn.owners_snooped.get(agent, False)
            if not msg.pending and was_owner and line.owner != agent:
                self._error(agent, f"RETURNED for {addr:#x} after its own release-class message ended "
                                   f"its ownership")
            if line.owner == agent:
                if msg.pending:
                    if txn is not None:
                        txn.wait_release.add(agent)
                else:
                    line.owner = None
            self._event(f"agent {agent} {msg}")
            self.busy_lines.add(addr)

    def _data_beats(self, agent, port, cycle):
        queue = port.inbound["dat"]
        while queue and queue[0][0] <= cycle:
            arrival, beat, flit_cycle = queue.popleft()
            port.beats.append((beat, flit_cycle, arrival))

    def _release_class(self, agent, port, cycle):
        queue = port.inbound["rel"]
        while queue and queue[0][0] <= cycle:
            arrival, msg, flit_cycle = queue[0]
            if msg.op == OP_WR_LINE and msg.data is None:
                if len(port.beats) < 2:
                    return
                data, beats_cycle = self._pair(agent, port, msg)
            else:
                data, beats_cycle = msg.data, None
            queue.popleft()
            self._credit(agent, "rel", flit_cycle, cycle)
            if beats_cycle is not None:
                for when in beats_cycle:
                    self._credit(agent, "dato", when, cycle)
            if msg.op == OP_WR_LINE:
                self._write_line(agent, msg, data)
            else:
                self._release(agent, msg)

    def _pair(self, agent, port, msg):
        """Take the next two data beats for a write-line, in arrival order."""
        halves = []
        cycles = []
        poisoned = msg.meta.get("poisoned", False)
        for expected in (0, 1):
            (txn, beat, err, value, bad), flit_cycle, _ = port.beats.popleft()
            cycles.append(flit_cycle)
            if not bad and (txn != msg.txn or beat != expected):
                self._error(agent, f"data beat txn={txn} beat={beat} paired with {msg}, beat {expected} expected")
            if err and not bad:
                self._error(agent, f"data beat with err set for {msg}")
            poisoned = poisoned or bad
            halves.append(value.to_bytes(32, "little"))
        msg.meta["poisoned"] = poisoned
        return halves[0] + halves[1], cycles

    def _write_line(self, agent, msg, data):
        addr = msg.line
        line = self.line_state(addr)
        if line.owner != agent:
            status = "stale"
            self.stale += 1
        elif msg.meta.get("poisoned"):
            status = "poisoned"
            line.owner = None
        elif self._take_failure(OP_WR_ACK, addr, agent):
            status = "failed"
            line.owner = None
        elif msg.ordered and (agent, msg.domain) in self.refusing:
            status = "refused"
            line.owner = None
        else:
            status = "applied"
            self.memory[addr] = merge_bytes(self.read_line(addr), data, msg.mask)
            line.owner = None

        # Refusal of the rest of the domain (H11)
        if msg.ordered and status != "applied":
            self.refusing.add((agent, msg.domain))
        record = WriteRecord(
            self.now, agent, addr, msg.mask, bytes(data), msg.domain, msg.seq, msg.ordered, msg.txn, status)
        self.log.append(record)
        for callback in self.on_write:
            callback(record)
        ack = Msg(OP_WR_ACK, txn=msg.txn, addr=addr, domain=msg.domain, seq=msg.seq, err=status != "applied")
        if agent in self.ack_hold:
            self.ack_hold[agent].append(ack)
        elif agent in self.swap_armed:
            self.swap_armed.discard(agent)
            self.swap_held[agent] = ack
        else:
            self._respond(agent, "rsp", ack)
            if agent in self.swap_held:
                self._respond(agent, "rsp", self.swap_held.pop(agent))
        self.stats["write_acks"] += 1
        self._event(f"agent {agent} {msg} {status}")
        self.busy_lines.add(addr)

    def _release(self, agent, msg):
        addr = msg.line
        line = self.line_state(addr)
        if line.owner != agent:
            self.stale += 1
            self._event(f"agent {agent} {msg} stale")
            return
        line.owner = None
        self.stats["releases"] += 1
        self._event(f"agent {agent} {msg}")
        self.busy_lines.add(addr)

    def _acquire_class(self, agent, port, cycle):
        queue = port.inbound["acq"]
        while queue and queue[0][0] <= cycle:
            arrival, msg, flit_cycle = queue.popleft()
            self._credit(agent, "acq", flit_cycle, arrival)
            addr = msg.line
            line = self.line_state(addr)
            if msg.op == OP_GET_OWN and agent == BRIDGE:
                busy = [t for t in line.queues.get(agent, ()) if t.msg.op == OP_GET_OWN]
                if busy or (line.active and line.active.agent == agent and line.active.msg.op == OP_GET_OWN):
                    self._error(agent, f"second get-ownership of {addr:#x} while one is outstanding")
            line.queues.setdefault(agent, deque()).append(Txn(agent, msg, arrival))
            self.busy_lines.add(addr)

    # LINE SERIALIZATION
    def _advance(self, addr):
        line = self.lines[addr]
        while True:
            if line.active is None:
                txn = self._next_requester(line)
                if txn is None:
                    self.busy_lines.discard(addr)
                    return
                line.active = txn
            if not self._progress(addr, line, line.active):
                return
            line.active = None

    def _next_requester(self, line):
        for step in range(1, NUM_AGENTS + 1):
            agent = (line.last_served + step) % NUM_AGENTS
            queue = line.queues.get(agent)
            if queue:
                line.last_served = agent
                txn = queue.popleft()
                if not queue:
                    del line.queues[agent]
                return txn
        return None

    def _progress(self, addr, line, txn):
        """Moves the active transaction on; returns True once it has completed."""
        agent = txn.agent
        op = txn.msg.op
        if txn.cancelled and not txn.started:
            return True
        if not txn.started:
            # A get-ownership from the owner waits for the owner's release-class message.
            if op == OP_GET_OWN and line.owner == agent:
                return False
            txn.started = True
            if op == OP_GET_OWN:
                targets = set(line.sharers)
                if line.owner is not None:
                    targets.add(line.owner)
            elif line.owner is not None:
                targets = {line.owner}
            else:
                targets = set()
            targets.discard(agent)
            for target in sorted(targets):
                self._snoop(target, addr, txn)

        if txn.snoops:
            return False
        if any(line.owner == waiter for waiter in txn.wait_release):
            return False

        if txn.cancelled:
            self._event(f"cancelled {txn.msg} of agent {agent}")
            return True
        if op == OP_GET_OWN:
            err = self._take_failure(OP_GRANT, addr, agent)
            if not err:
                line.owner = agent
                line.sharers.clear()
            grant = Msg(OP_GRANT, txn=txn.msg.txn, addr=addr, err=err)
            if agent != BRIDGE:
                grant.data = self.read_line(addr)
            self._respond(agent, "rsp", grant, self._take_delay(OP_GRANT, addr, agent) + self._jitter())
            self.stats["grants"] += 1
        else:
            err = self._take_failure(OP_RD_DATA, addr, agent)
            if op == OP_RD_SHARED and not err:
                line.sharers.add(agent)
            data = Msg(OP_RD_DATA, txn=txn.msg.txn, addr=addr, err=err, data=self.read_line(addr))
            self._respond(agent, "dati", data, self._take_delay(OP_RD_DATA, addr, agent) + self._jitter())
            self.stats["read_data"] += 1
        self._event(f"served {txn.msg} of agent {agent}")
        return True

    def _snoop(self, target, addr, txn):
        port = self.ports[target]
        if not port.free_tags:
            raise RuntimeError(f"home model ran out of snoop tags for agent {target}")
        tag = port.free_tags.popleft()
        port.snoops[tag] = addr
        txn.snoops[target] = tag
        txn.owners_snooped[target] = self.lines[addr].owner == target
        snoop = Msg(OP_SNP_INV, txn=tag, addr=addr)
        delay = self._jitter()
        if delay:
            self.deferred.append((self.now + delay, target, "snp", snoop))
        else:
            port.outbox["snp"].append((self.now + self.snoop_latency, snoop))
        self.stats["snoops"] += 1

    def _jitter(self):
        # Write-acks never take jitter, so they stay in application order.
        return self.rng.randint(0, self.jitter) if self.jitter else 0

    def _respond(self, agent, channel, msg, delay=0):
        if delay:
            self.deferred.append((self.now + delay, agent, channel, msg))
            return
        latency = self.snoop_latency if channel == "snp" else self.from_latency
        self.ports[agent].outbox[channel].append((self.now + latency, msg))

    # REPORTING
    def _error(self, agent, text):
        self.errors.append(f"cycle {self.now}: agent {agent}: {text}")

    def _event(self, text):
        if self.trace:
            self.events.append((self.now, text))

    def describe(self, addr):
        line = self.lines.get(line_of(addr))
        if line is None:
            return f"{line_of(addr):#x}: untouched"
        active = "" if line.active is None else f" active={OP_NAMES[line.active.msg.op]}@{line.active.agent}"
        return f"{line_of(addr):#x}: owner={line.owner} sharers={sorted(line.sharers)}{active}"
