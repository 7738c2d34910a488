import random
from collections import deque

from dv.model.hn_flit import (
    FLIT_BYTES,
    FULL_MASK,
    HALF_BYTES,
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    RELEASE_OPS,
    Msg,
    bad_parity_bytes,
    beat_vector,
    decode,
    decode_dat_hdr,
    describe,
    flit_with_parity,
    line_from_halves,
    line_halves,
)

# Credits the home grants each agent, by pool
HOME_POOLS = {"acq": 16, "rel": 16, "dati": 32, "srsp": 16}
CRD_MAX = 64
TXNS = 256


class AgentPort:
    """Agent side of one home link: credits both ways, the four-phase handshake and parity.

    receive() takes what the home drove in the last cycle; transmit() returns what the agent drives
    in the next one. The agent above it queues messages with send_req(), send_beats() and
    send_srsp(), and gets flits through on_snp, on_rsp and on_dato.
    """

    def __init__(self, index, seed, grants=None, credit_stall=0.0, send_stall=0.0, beat_swap=0.0):
        self.index = index
        self.rng = random.Random(f"port{index}:{seed}")
        self.grants = dict(grants or {"snp": 8, "rsp": 16, "dato": 16})
        self.credit_stall = credit_stall  # chance that a due credit pulse waits a cycle
        self.send_stall = send_stall  # chance that a channel sends nothing this cycle
        self.beat_swap = beat_swap  # chance that a write-line's beat 1 is sent ahead of beat 0
        self.errors = []
        self.on_snp = None
        self.on_rsp = None
        self.on_dato = None
        self.on_lost = None
        self.on_up = None

        self.want_up = True
        self.req = 0
        self.up = False
        self.up_cycle = None
        self.down_cycle = -1
        self.grace = 0
        self.ack_seen = 0
        self.rejoin_at = 0
        self.acq_q = deque()
        self.rel_q = deque()
        self.dati_q = deque()
        self.srsp_q = deque()
        self.held = dict.fromkeys(HOME_POOLS, 0)
        self.pulses = dict.fromkeys(HOME_POOLS, 0)
        self.sent = dict.fromkeys(HOME_POOLS, 0)
        self.home_held = dict.fromkeys(self.grants, 0)
        self.owed = dict.fromkeys(self.grants, 0)
        self.bad_dpar_allowed = 0
        self.first_credit = dict.fromkeys(HOME_POOLS)  # cycle of each pool's first pulse after link-up
        self.counts = {name: 0 for name in ("req", "dati", "srsp", "snp", "rsp", "dato", "up", "lost")}

    # QUEUES
    def send_req(self, msg, rel_class=None, first=False):
        queue = self.rel_q if msg.op in RELEASE_OPS else self.acq_q
        if first:
            queue.appendleft((msg, rel_class))
        else:
            queue.append((msg, rel_class))

    def send_beats(self, txn, data, bad_beat=None):
        halves = line_halves(data)
        for beat in (1, 0) if self.rng.random() < self.beat_swap else (0, 1):
            self.dati_q.append((txn, beat, halves[beat], bad_beat == beat))

    def send_srsp(self, msg):
        self.srsp_q.append(msg)

    def idle(self):
        return not (self.acq_q or self.rel_q or self.dati_q or self.srsp_q)

    def drop(self):
        """Lower the link request; the link is down from the next cycle on."""
        self.want_up = False

    def rejoin(self, cycle):
        self.want_up = True
        self.rejoin_at = cycle

    # HOME TO AGENT
    def receive(self, now, pins):
        ack = pins["link_ack"]
        if ack is None:
            self._error(now, "agent_link_ack_o is X")
            ack = 0
        if ack and not self.ack_seen and not self.req:
            self._error(now, "agent_link_ack_o rose while the agent's request was low")
        if self.up and not ack:
            self._lost(now, "acknowledge fell")
        if not self.up and ack and self.req and not self.ack_seen:
            self._bring_up(now)
        self.ack_seen = ack
        if not self.up:
            self._check_quiet(now, pins)
            return

        for pool, pulse in (("acq", pins["req_crd"] & 1), ("rel", pins["req_crd"] >> 1 & 1),
                            ("dati", pins["dati_crd"]), ("srsp", pins["srsp_crd"])):
            if pulse:
                self.held[pool] += 1
                self.pulses[pool] += 1
                if self.first_credit[pool] is None:
                    self.first_credit[pool] = now
                if self.pulses[pool] > HOME_POOLS[pool] + self.sent[pool]:
                    self._error(now, f"home returned more {pool} credits than it grants plus the flits sent "
                                     f"({self.pulses[pool]} pulses, {self.sent[pool]} flits)")
        self._receive_flit(now, pins, "snp", OP_SNP_INV)
        self._receive_flit(now, pins, "rsp", None)
        self._receive_dato(now, pins)

    def _check_quiet(self, now, pins):
        if now <= self.down_cycle + self.grace:
            return
        for name in ("snp", "rsp", "dato"):
            if pins[f"{name}_valid"]:
                self._error(now, f"{name.upper()} flit while the link is down")

    def _take(self, now, pool, what):
        if self.home_held[pool] == 0:
            self._error(now, f"{what} sent without a {pool} credit")
        else:
            self.home_held[pool] -= 1
        self.owed[pool] += 1

    def _receive_flit(self, now, pins, name, op):
        if not pins[f"{name}_valid"]:
            return
        flit, parity = pins[f"{name}_flit"], pins[f"{name}_par"]
        if flit is None or parity is None:
            self._error(now, f"{name.upper()} flit has X while valid")
            return
        msg, problems = decode(flit)
        self.counts[name] += 1
        self._take(now, name, f"{name.upper()} {describe(msg)}")
        bad = bad_parity_bytes(flit, parity, FLIT_BYTES)
        if bad:
            self._error(now, f"{name.upper()} {describe(msg)} has bad parity in bytes {bad}")
        for problem in problems:
            self._error(now, f"{name.upper()} {describe(msg)}: {problem}")
        if op is not None and msg.op != op:
            self._error(now, f"{name.upper()} carries {describe(msg)}")
            return
        callback = self.on_snp if name == "snp" else self.on_rsp
        if callback:
            callback(now, msg)

    def _receive_dato(self, now, pins):
        if not pins["dato_valid"]:
            return
        fields = [pins[key] for key in ("dato_hdr", "dato_hpar", "dato_data", "dato_dpar")]
        if None in fields:
            self._error(now, "DAT out beat has X while valid")
            return
        hdr, hpar, half, dpar = fields
        (txn, beat, err), problems = decode_dat_hdr(hdr)
        self.counts["dato"] += 1
        self._take(now, "dato", f"DAT out txn={txn} beat={beat}")
        if bad_parity_bytes(hdr, hpar, 2):
            self._error(now, f"DAT out header txn={txn} beat={beat} has bad parity")
        for problem in problems:
            self._error(now, f"DAT out txn={txn}: {problem}")
        if bad_parity_bytes(half, dpar, HALF_BYTES):
            if self.bad_dpar_allowed:
                self.bad_dpar_allowed -= 1
            else:
                self._error(now, f"DAT out data txn={txn} beat={beat} has bad parity")
        if self.on_dato:
            self.on_dato(now, txn, beat, err, half, dpar)

    # AGENT TO HOME
    def transmit(self, now):
        drive = {"link_req": 0, "req": None, "dati": None, "srsp": None, "snp_crd": 0, "rsp_crd": 0, "dato_crd": 0}
        if self.want_up and not self.req and not self.ack_seen and now >= self.rejoin_at:
            self.req = 1
        if not self.want_up and self.req:
            self.req = 0
            if self.up:
                self._lost(now, "request dropped")
        drive["link_req"] = self.req
        if not self.up:
            return drive

        for pool in self.grants:
            if self.owed[pool] and self.rng.random() >= self.credit_stall:
                if self.home_held[pool] < CRD_MAX:
                    self.owed[pool] -= 1
                    self.home_held[pool] += 1
                    drive[f"{pool}_crd"] = 1

        if self.rng.random() >= self.send_stall:
            queue, pool = self._pick_req()
            if queue is not None:
                msg, rel_class = queue.popleft()
                drive["req"] = flit_with_parity(msg, rel_class)
                self._spend(pool, "req")
        if self.dati_q and self.held["dati"] and self.rng.random() >= self.send_stall:
            txn, beat, half, bad = self.dati_q.popleft()
            hdr, hpar, data, dpar = beat_vector(txn, beat, False, half)
            if bad:
                dpar ^= 1 << self.rng.randrange(HALF_BYTES)
            drive["dati"] = (hdr, hpar, data, dpar)
            self._spend("dati", "dati")
        if self.srsp_q and self.held["srsp"] and self.rng.random() >= self.send_stall:
            msg = self.srsp_q.popleft()
            drive["srsp"] = flit_with_parity(msg)
            self._spend("srsp", "srsp")
        return drive

    def _pick_req(self):
        ready = []
        if self.rel_q and self.held["rel"]:
            ready.append((self.rel_q, "rel"))
        if self.acq_q and self.held["acq"]:
            ready.append((self.acq_q, "acq"))
        if not ready:
            return None, None
        return ready[0] if len(ready) == 1 or self.rng.random() < 0.6 else ready[1]

    def _spend(self, pool, channel):
        self.held[pool] -= 1
        self.sent[pool] += 1
        self.counts[channel] += 1

    # LINK STATE
    def _bring_up(self, now):
        self.up = True
        self.up_cycle = now
        self.counts["up"] += 1
        self.held = dict.fromkeys(HOME_POOLS, 0)
        self.pulses = dict.fromkeys(HOME_POOLS, 0)
        self.sent = dict.fromkeys(HOME_POOLS, 0)
        self.home_held = dict.fromkeys(self.grants, 0)
        self.owed = dict(self.grants)
        self.first_credit = dict.fromkeys(HOME_POOLS)
        if self.on_up:
            self.on_up(now)

    def _lost(self, now, reason):
        self.up = False
        self.down_cycle = now
        # The home sees a dropped request only through its input register, so flits it had already
        # decided may still come in the next two cycles. After its own drop it sends nothing.
        self.grace = 2 if reason == "request dropped" else 0
        self.counts["lost"] += 1
        for queue in (self.acq_q, self.rel_q, self.dati_q, self.srsp_q):
            queue.clear()
        self.held = dict.fromkeys(HOME_POOLS, 0)
        self.owed = dict.fromkeys(self.grants, 0)
        if reason == "acknowledge fell":
            # A home-side drop is followed by a full handshake: the request falls before it rises.
            self.req = 0
            self.rejoin_at = now + 4
        if self.on_lost:
            self.on_lost(now, reason)

    def _error(self, now, text):
        self.errors.append(f"cycle {now}: agent {self.index}: {text}")


class TxnPool:
    def __init__(self, rng):
        self.free = list(range(TXNS))
        rng.shuffle(self.free)

    def take(self):
        return self.free.pop() if self.free else None

    def give(self, txn):
        self.free.insert(0, txn)


class CpuAgent:
    """A CPU cache on one link, keeping the agent rules A1 to A4."""

    def __init__(self, port, seed, lines=(), rate=0.0, max_outstanding=8, initial=None):
        self.port = port
        self.index = port.index
        self.rng = random.Random(f"cpu{port.index}:{seed}")
        self.lines = list(lines)
        self.rate = rate
        self.max_outstanding = max_outstanding
        self.cache = {}  # line -> [state, data, dirty]
        self.outstanding = {}  # line -> request record
        self.by_txn = {}
        self.txns = TxnPool(self.rng)
        self.released = {}  # line -> release-class messages sent and not known applied
        self.wr_txn = 0
        self.wr_pending = deque()  # (txn, line) awaiting write-ack
        self.hold = set()  # owned lines whose write-back after a snoop waits for unhold()
        self.deferred = []
        self.errors = []
        self.completed = []  # (cycle, op, line, data) of finished requests
        self.stats = {"ops": 0, "snooped": 0, "writebacks": 0, "releases": 0, "drops": 0}
        port.on_snp = self._snoop
        port.on_rsp = self._response
        port.on_dato = self._data
        port.on_lost = self._lost

    # REQUESTS
    def request(self, op, line, new_data=None):
        """Issue op on line. new_data is stored once ownership arrives (full-line write)."""
        txn = self.txns.take()
        if txn is None or line in self.outstanding:
            return False
        record = {"op": op, "line": line, "txn": txn, "snooped": False, "beats": {}, "new_data": new_data,
                  "upgrade": op == OP_GET_OWN and line in self.cache}
        self.outstanding[line] = record
        self.by_txn[txn] = record
        self.port.send_req(Msg(op, txn=txn, addr=line))
        self.stats["ops"] += 1
        return True

    def write_back(self, line):
        state, data, dirty = self.cache.pop(line)
        if dirty:
            self._write_line(line, data)
        else:
            self._release(line)

    def unhold(self):
        """Sends the write-backs that snoops asked for on held lines."""
        self.hold.clear()
        for line in self.deferred:
            if line in self.cache:
                self.write_back(line)
        self.deferred.clear()

    def _write_line(self, line, data):
        self.wr_txn = (self.wr_txn + 1) % TXNS
        self.port.send_req(Msg(OP_WR_LINE, txn=self.wr_txn, addr=line, mask=FULL_MASK))
        self.port.send_beats(self.wr_txn, data)
        self.wr_pending.append((self.wr_txn, line))
        self.released[line] = self.released.get(line, 0) + 1
        self.stats["writebacks"] += 1

    def _release(self, line):
        self.port.send_req(Msg(OP_RELEASE, txn=0, addr=line))
        self.released[line] = self.released.get(line, 0) + 1
        self.stats["releases"] += 1

    def idle(self):
        return not self.outstanding and not self.wr_pending and not self.deferred and self.port.idle()

    def copies(self):
        return {line: entry[0] for line, entry in self.cache.items()}

    # RANDOM TRAFFIC
    def tick(self, now):
        if not self.port.up or not self.lines or self.rng.random() >= self.rate:
            return
        if len(self.outstanding) >= self.max_outstanding:
            return
        line = self.rng.choice(self.lines)
        if line in self.outstanding:
            return
        entry = self.cache.get(line)
        draw = self.rng.random()
        if entry is None:
            if draw < 0.25:
                self.request(OP_RD_ONCE, line)
            elif draw < 0.55:
                self.request(OP_RD_SHARED, line)
            elif draw < 0.8:
                self.request(OP_RD_UNIQUE, line)
            else:
                self.request(OP_GET_OWN, line, new_data=self.rng.randbytes(LINE_BYTES))
        elif entry[0] == "S":
            if draw < 0.3:
                del self.cache[line]
                self.stats["drops"] += 1
            elif draw < 0.7:
                self.request(OP_GET_OWN, line, new_data=self._modify(entry[1]))
            else:
                self.request(OP_RD_ONCE, line)
        else:
            if draw < 0.4:
                entry[1] = self._modify(entry[1])
                entry[2] = True
            elif draw < 0.9:
                self.write_back(line)
            else:
                self.request(OP_RD_ONCE, line)

    def _modify(self, data):
        out = bytearray(data)
        for _ in range(4):
            out[self.rng.randrange(LINE_BYTES)] = self.rng.randrange(256)
        return bytes(out)

    # SNOOPS
    def _snoop(self, now, msg):
        line = msg.line
        record = self.outstanding.get(line)
        entry = self.cache.get(line)
        pending = False
        self.stats["snooped"] += 1
        if record is not None and record["op"] in (OP_GET_OWN, OP_RD_UNIQUE):
            record["snooped"] = True
            pending = True
            self.cache.pop(line, None)
        elif entry is not None and entry[0] == "M":
            if line in self.hold:
                self.deferred.append(line)
            else:
                self.write_back(line)
            pending = True
        else:
            if record is not None:
                record["snooped"] = True
            if entry is not None:
                del self.cache[line]
            pending = self.released.get(line, 0) > 0 or self.rng.random() < 0.2
        self.port.send_srsp(Msg(OP_SNP_RSP, txn=msg.txn, addr=line, pending=pending))

    # ANSWERS
    def _response(self, now, msg):
        if msg.op == OP_GRANT:
            record = self.by_txn.get(msg.txn)
            if record is None or record["op"] != OP_GET_OWN:
                self.errors.append(f"cycle {now}: agent {self.index}: grant txn={msg.txn} for no get-ownership")
                return
            self._finish(now, record, None)
        elif msg.op == OP_WR_ACK:
            if not self.wr_pending:
                self.errors.append(f"cycle {now}: agent {self.index}: write-ack with no write-line outstanding")
                return
            txn, line = self.wr_pending.popleft()
            if txn != msg.txn:
                self.errors.append(f"cycle {now}: agent {self.index}: write-ack txn={msg.txn}, expected {txn}")
            self._unrelease(line)
        else:
            self.errors.append(f"cycle {now}: agent {self.index}: RSP {describe(msg)}")

    def _unrelease(self, line):
        count = self.released.get(line, 0) - 1
        if count > 0:
            self.released[line] = count
        else:
            self.released.pop(line, None)

    def _data(self, now, txn, beat, err, half, dpar):
        record = self.by_txn.get(txn)
        if record is None or record["op"] not in (OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE):
            self.errors.append(f"cycle {now}: agent {self.index}: data txn={txn} for no read")
            return
        record["beats"][beat] = half
        record["err"] = record.get("err", False) or err
        if len(record["beats"]) == 2:
            self._finish(now, record, line_from_halves([record["beats"][0], record["beats"][1]]))

    def _finish(self, now, record, data):
        line, op = record["line"], record["op"]
        del self.outstanding[line]
        del self.by_txn[record["txn"]]
        self.txns.give(record["txn"])
        self.completed.append((now, op, line, data))
        if op != OP_RD_ONCE:
            self.released.pop(line, None)
        if op == OP_RD_SHARED and not record["snooped"]:
            self.cache[line] = ["S", data, False]
        elif op == OP_RD_UNIQUE:
            data = self._modify(data)
            if record["snooped"]:
                self._write_line(line, data)
            else:
                self.cache[line] = ["M", data, True]
        elif op == OP_GET_OWN:
            if record["snooped"] and record["upgrade"]:
                self._release(line)
            elif record["snooped"]:
                self._write_line(line, record["new_data"])
            else:
                self.cache[line] = ["M", record["new_data"], True]

    def _lost(self, now, reason):
        self.cache.clear()
        self.deferred.clear()
        self.outstanding.clear()
        self.by_txn.clear()
        self.txns = TxnPool(self.rng)
        self.released.clear()
        self.wr_pending.clear()


class BridgeAgent:
    """A bridge on one link: get-ownership then write-line per line, ordered domains, read-once.

    Snoops are answered as the bridge's snoop table does: PENDING with no tracker or one not yet
    owning the line, PENDING from the owner at the head of its chain (which then commits at once),
    and RETURNED from an owner that is not the head (which gives the line up and asks again).
    """

    def __init__(self, port, seed, lines=(), rate=0.0, max_trackers=16, max_reads=8, domains=4):
        self.port = port
        self.index = port.index
        self.rng = random.Random(f"bridge{port.index}:{seed}")
        self.lines = list(lines)
        self.rate = rate
        self.max_trackers = max_trackers
        self.max_reads = max_reads
        self.domains = domains
        self.trackers = []  # in allocation order
        self.chains = {}  # domain -> trackers in AW order
        self.seq = {}  # domain -> next sequence number
        self.txns = TxnPool(self.rng)
        self.slot = 0
        self.acks = deque()  # (slot, domain, seq, line)
        self.reads = {}  # txn -> record
        self.errors = []
        self.completed = []
        self.ack_log = []  # (cycle, slot, domain, seq, err, line)
        self.stats = {"writes": 0, "retries": 0, "reads": 0, "pending": 0, "returned": 0, "commits": 0}
        port.on_snp = self._snoop
        port.on_rsp = self._response
        port.on_dato = self._data
        port.on_lost = self._lost

    # REQUESTS
    def write(self, line, data, mask=FULL_MASK, domain=0, ordered=True, bad_beat=None):
        tracker = {"line": line, "data": data, "mask": mask, "domain": domain, "ordered": ordered,
                   "state": "wait", "snooped": False, "txn": None, "bad_beat": bad_beat}
        self.trackers.append(tracker)
        self.chains.setdefault(domain, []).append(tracker)
        self.stats["writes"] += 1
        return tracker

    def read_once(self, line):
        txn = self.txns.take()
        if txn is None:
            return None
        self.reads[txn] = {"line": line, "beats": {}}
        self.port.send_req(Msg(OP_RD_ONCE, txn=txn, addr=line))
        self.stats["reads"] += 1
        return txn

    def send_raw_write(self, line, data, mask=FULL_MASK, domain=0, ordered=False, bad_beat=None):
        """A write-line without ownership, as a stale one arrives at the home."""
        return self._send_write_line(line, data, mask, domain, ordered, bad_beat)

    def send_raw_release(self, line):
        self.port.send_req(Msg(OP_RELEASE, txn=0, addr=line))

    def idle(self):
        return not self.trackers and not self.acks and not self.reads and self.port.idle()

    def copies(self):
        return {t["line"]: "M" for t in self.trackers if t["state"] == "owned"}

    # TRACKERS
    def tick(self, now):
        if not self.port.up:
            return
        if self.lines and self.rng.random() < self.rate:
            self._random_request()
        busy = set()
        for tracker in self.trackers:
            if tracker["state"] == "wait" and tracker["line"] not in busy:
                self._get_own(tracker)
            busy.add(tracker["line"])
        for tracker in list(self.trackers):
            if tracker["state"] == "owned" and self._is_head(tracker):
                self._commit(tracker)

    def _random_request(self):
        line = self.rng.choice(self.lines)
        if self.rng.random() < 0.25:
            if len(self.reads) < self.max_reads:
                self.read_once(line)
            return
        if len(self.trackers) >= self.max_trackers:
            return
        draw = self.rng.random()
        if draw < 0.6:
            mask = FULL_MASK
        elif draw < 0.9:
            mask = self.rng.getrandbits(64)
        else:
            mask = self.rng.getrandbits(32) << (32 * self.rng.randrange(2))
        self.write(line, self.rng.randbytes(LINE_BYTES), mask, domain=self.rng.randrange(self.domains),
                   ordered=self.rng.random() < 0.7)

    def _get_own(self, tracker):
        txn = self.txns.take()
        if txn is None:
            return
        tracker["txn"] = txn
        tracker["state"] = "asked"
        tracker["snooped"] = False
        self.port.send_req(Msg(OP_GET_OWN, txn=txn, addr=tracker["line"]))

    def _is_head(self, tracker):
        return not tracker["ordered"] or self.chains[tracker["domain"]][0] is tracker

    def _commit(self, tracker):
        self.trackers.remove(tracker)
        chain = self.chains[tracker["domain"]]
        chain.remove(tracker)
        tracker["state"] = "committed"
        self.stats["commits"] += 1
        self._send_write_line(tracker["line"], tracker["data"], tracker["mask"], tracker["domain"],
                              tracker["ordered"], tracker["bad_beat"])

    def _send_write_line(self, line, data, mask, domain, ordered, bad_beat):
        self.slot = (self.slot + 1) % TXNS
        seq = self.seq.get(domain, 0)
        self.seq[domain] = (seq + 1) % 256
        msg = Msg(OP_WR_LINE, txn=self.slot, addr=line, mask=mask, domain=domain, seq=seq, ordered=ordered)
        self.port.send_req(msg)
        self.port.send_beats(self.slot, data, bad_beat)
        self.acks.append((self.slot, domain, seq, line))
        return msg

    def _give_up(self, tracker, release):
        if release:
            self.port.send_req(Msg(OP_RELEASE, txn=tracker["txn"], addr=tracker["line"]))
        tracker["state"] = "wait"
        self.stats["retries"] += 1

    # SNOOPS
    def _snoop(self, now, msg):
        tracker = next((t for t in self.trackers if t["line"] == msg.line and t["state"] in ("asked", "owned")), None)
        pending = True
        if tracker is None:
            pass
        elif tracker["state"] == "asked":
            tracker["snooped"] = True
        elif self._is_head(tracker):
            self._commit(tracker)
        else:
            pending = False
            self._give_up(tracker, release=False)
        self.stats["pending" if pending else "returned"] += 1
        self.port.send_srsp(Msg(OP_SNP_RSP, txn=msg.txn, addr=msg.line, pending=pending))

    # ANSWERS
    def _response(self, now, msg):
        if msg.op == OP_GRANT:
            tracker = next((t for t in self.trackers if t["txn"] == msg.txn and t["state"] == "asked"), None)
            if tracker is None:
                self.errors.append(f"cycle {now}: agent {self.index}: grant txn={msg.txn} for no get-ownership")
                return
            self.txns.give(tracker["txn"])
            if msg.err:
                self.trackers.remove(tracker)
                self.chains[tracker["domain"]].remove(tracker)
                return
            tracker["state"] = "owned"
            if tracker["snooped"]:
                if self._is_head(tracker):
                    self._commit(tracker)
                else:
                    self._give_up(tracker, release=True)
        elif msg.op == OP_WR_ACK:
            if not self.acks:
                self.errors.append(f"cycle {now}: agent {self.index}: write-ack with no write-line outstanding")
                return
            slot, domain, seq, line = self.acks.popleft()
            self.ack_log.append((now, msg.txn, msg.domain, msg.seq, msg.err, line))
            if (msg.txn, msg.domain, msg.seq) != (slot, domain, seq):
                self.errors.append(f"cycle {now}: agent {self.index}: write-ack {describe(msg)}, expected slot {slot} "
                                   f"dom {domain} seq {seq}")
        else:
            self.errors.append(f"cycle {now}: agent {self.index}: RSP {describe(msg)}")

    def _data(self, now, txn, beat, err, half, dpar):
        record = self.reads.get(txn)
        if record is None:
            self.errors.append(f"cycle {now}: agent {self.index}: data txn={txn} for no read-once")
            return
        record["beats"][beat] = (half, err)
        if len(record["beats"]) == 2:
            del self.reads[txn]
            self.txns.give(txn)
            halves = [record["beats"][0][0], record["beats"][1][0]]
            self.completed.append((now, OP_RD_ONCE, record["line"], line_from_halves(halves)))

    def _lost(self, now, reason):
        self.trackers.clear()
        self.chains.clear()
        self.acks.clear()
        self.reads.clear()
        self.txns = TxnPool(self.rng)

