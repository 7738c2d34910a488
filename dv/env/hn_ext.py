from collections import deque

from cocotb.triggers import RisingEdge

from dv.env.hn_core import AGENTS, FLIT_BITS, HnCore
from dv.env.hn_env import HnEnv
from dv.model.hn_flit import (
    FLIT_BYTES,
    HALF_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_LOCK,
    OP_LOCK_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_UNLOCK,
    Msg,
    decode,
    describe,
    op_name,
)
from dv.model.hn_lock import PAGE_MASK, LockModel, in_window

# REGISTER MAP
REG = {
    "ID": 0x000, "STATUS": 0x004, "LINK_STATUS": 0x008, "AGENT_OFFLINE": 0x00C, "RANGE_BASE": 0x010,
    "RANGE_LIMIT": 0x014, "LOCK_BASE": 0x018, "LOCK_LIMIT": 0x01C, "SNP_TIMEOUT": 0x020, "MEM_TIMEOUT": 0x024,
    "TICK_DIV": 0x028, "FAULT_STATUS": 0x030, "FAULT_PROMOTE": 0x034, "FAULT_IRQ_EN": 0x038, "FAULT_FIRST": 0x03C,
    "INJ_CTRL": 0x040, "STALE_COUNT": 0x050, "EVICT_COUNT": 0x054, "REFUSE_COUNT": 0x058,
    "LOCK_GRANT_COUNT": 0x05C, "LOCK_ERR_COUNT": 0x060,
}
TRK_CAP_BASE = 0x100
WR_CAP_BASE = 0x140

# FAULT CODES
HFC = {
    "REQ_HDR_PAR": 1, "SRSP_HDR_PAR": 2, "DATI_HDR_PAR": 3, "DATI_DATA_PAR": 4, "NO_CREDIT": 5, "SNP_TAG": 6,
    "SNP_TIMEOUT": 7, "MEM_TIMEOUT": 8, "MEM_BRESP": 9, "MEM_RRESP": 10, "MEM_RDATA_PAR": 11, "MEM_RCTL_PAR": 12,
    "MEM_BCTL_PAR": 13, "SF_PAR": 14, "BUF_PAR": 15, "EGR_PAR": 16, "STALE": 17, "LOCK_ERR": 18, "RANGE": 19,
}
FAULT_LIMIT = 16  # cycles from the flit, beat or RAM read to fault_event_o

# INJECTION POINTS
HINJ = {"REQ": 0, "DATI": 1, "SRSP": 2, "SNP": 3, "RSP": 4, "DATO": 5, "MEM_R": 6, "MEM_B": 7, "MEM_W": 8,
        "MEM_AX": 9, "SF": 10, "DBUF": 11, "WBUF": 12, "RBUF": 13}

# Bit positions of a pin flip, payload first and then parity
PIN_FIELDS = {
    "req": (("flit", FLIT_BITS), ("par", FLIT_BYTES)),
    "srsp": (("flit", FLIT_BITS), ("par", FLIT_BYTES)),
    "dati": (("data", 256), ("dpar", HALF_BYTES), ("hdr", 16), ("hpar", 2)),
    "mem_r": (("rid", 6), ("rresp", 2), ("rlast", 1), ("rctl_par", 2), ("rdata", 256), ("rdata_par", HALF_BYTES)),
    "mem_b": (("bid", 6), ("bresp", 2), ("bpar", 2)),
}
COHERENT_OPS = (OP_RD_ONCE, OP_GET_OWN, OP_RD_SHARED, OP_RD_UNIQUE)
MEM_PINS = {"rid": "m_rid_i", "rresp": "m_rresp_i", "rlast": "m_rlast_i", "rctl_par": "m_rctl_par_i",
            "rdata": "m_rdata_i", "rdata_par": "m_rdata_par_i", "bid": "m_bid_i", "bresp": "m_bresp_i",
            "bpar": "m_bpar_i"}


def pin_field(channel, bit):
    """(field, bit within field) of a flip, or None past the end."""
    for name, width in PIN_FIELDS[channel]:
        if bit < width:
            return name, bit
        bit -= width
    return None


def page(addr):
    return (addr >> 12) & PAGE_MASK


class NullModel:
    """Stands in for the reference model where a test puts the home into a fatal state on purpose."""

    def __init__(self):
        self.errors = []
        self.stats = {"evictions": 0, "snoops": 0, "grants": 0, "reads": 0, "acks": 0, "err_acks": 0}

    def __getattr__(self, name):
        return lambda *args, **kwargs: None


class ErrorAnswers:
    """Requests that the home must answer with error status: zero data with err, or a grant with err."""

    def __init__(self):
        self.open = {}  # (agent, txn) -> record
        self.done = []
        self.errors = []

    def expect(self, cycle, agent, msg):
        self.open[(agent, msg.txn)] = {"agent": agent, "op": msg.op, "txn": msg.txn, "line": msg.line,
                                       "sent": cycle, "beats": {}, "answered": None}

    def handles(self, agent, txn):
        return (agent, txn) in self.open

    def rsp(self, now, agent, msg):
        record = self.open.pop((agent, msg.txn))
        if record["op"] != OP_GET_OWN or msg.op != OP_GRANT:
            self.errors.append(f"cycle {now}: agent {agent}: {describe(msg)} answers {op_name(record['op'])} of "
                               f"{record['line']:#x}, which needs an error answer of its own kind")
        elif not msg.err or msg.line != record["line"]:
            self.errors.append(f"cycle {now}: agent {agent}: {describe(msg)} for a get-ownership of "
                               f"{record['line']:#x} that must be refused with err")
        record["answered"] = now
        self.done.append(record)

    def dato(self, now, agent, txn, beat, err, half):
        record = self.open[(agent, txn)]
        if record["op"] == OP_GET_OWN:
            self.errors.append(f"cycle {now}: agent {agent}: DAT out txn={txn} for a get-ownership")
            return
        if beat in record["beats"] or (not record["beats"] and beat != 0):
            self.errors.append(f"cycle {now}: agent {agent}: error beat {beat} txn={txn} out of order or twice")
        if not err or half:
            self.errors.append(f"cycle {now}: agent {agent}: beat {beat} of a refused {op_name(record['op'])} of "
                               f"{record['line']:#x} must be zeros with err (err={int(err)})")
        record["beats"][beat] = now
        if len(record["beats"]) == 2:
            del self.open[(agent, txn)]
            record["answered"] = now
            self.done.append(record)

    def link_down(self, agent):
        for key in [key for key in self.open if key[0] == agent]:
            del self.open[key]


class FaultMonitor:
    """fault_event_o and fault_code_o per cycle, and the levels of fault_fatal_o and fault_irq_o."""

    def __init__(self):
        self.events = []  # (cycle, code)
        self.levels = {"fault_fatal_o": [], "fault_irq_o": []}  # (cycle, value) at each change
        self.last = {"fault_fatal_o": 0, "fault_irq_o": 0}
        self.errors = []

    def sample(self, now, read, in_reset):
        event = read("fault_event_o")
        if event is None and not in_reset:
            self.errors.append(f"cycle {now}: fault_event_o is unknown")
        if event:
            code = read("fault_code_o")
            if code is None:
                self.errors.append(f"cycle {now}: fault_code_o is unknown with fault_event_o high")
            self.events.append((now, code))
        for name in self.levels:
            value = read(name)
            if value is None:
                if not in_reset:
                    self.errors.append(f"cycle {now}: {name} is unknown")
                continue
            if value != self.last[name]:
                self.levels[name].append((now, value))
                self.last[name] = value

    def codes(self, since=0):
        return [code for cycle, code in self.events if cycle >= since]

    def first(self, code, since=0):
        return next((cycle for cycle, seen in self.events if seen == code and cycle >= since), None)

    def level(self, name):
        return self.last[name]


class LockClient:
    """Lock and unlock messages of one agent, sent with txns from the agent's own pool.

    lock() returns a ticket whose "grant" becomes (cycle, txn, line, err) when its lock-grant arrives.
    """

    def __init__(self, core, agent):
        self.core = core
        self.index = agent
        self.waiting = {}  # txn -> ticket
        self.errors = []

    @property
    def port(self):
        return self.core.ports[self.index]

    def lock(self, line):
        txn = self.core.agents[self.index].txns.take()
        assert txn is not None, f"agent {self.index} has no txn left for a lock"
        ticket = {"txn": txn, "line": line, "grant": None}
        self.waiting[txn] = ticket
        self.port.send_req(Msg(OP_LOCK, txn=txn, addr=line))
        return ticket

    def unlock(self, line):
        self.port.send_req(Msg(OP_UNLOCK, txn=0, addr=line))

    def on_grant(self, now, msg):
        ticket = self.waiting.pop(msg.txn, None)
        if ticket is None:
            self.errors.append(f"cycle {now}: agent {self.index}: lock-grant txn={msg.txn} for no lock outstanding")
            return
        if msg.line != ticket["line"]:
            self.errors.append(f"cycle {now}: agent {self.index}: lock-grant txn={msg.txn} carries {msg.line:#x}, "
                               f"the lock was {ticket['line']:#x}")
        self.core.agents[self.index].txns.give(msg.txn)
        ticket["grant"] = (now, msg.txn, ticket["line"], msg.err)

    def lost(self):
        self.waiting.clear()

    def idle(self):
        return not self.waiting


class ExtCore(HnCore):
    """HnCore with the lock unit, error answers, the fault outputs and fault injection at the pins."""

    def __init__(self, *args, model=True, **options):
        self.locks = LockModel(AGENTS)
        self.lock_clients = {}
        self.refused = ErrorAnswers()
        self.faults = FaultMonitor()
        self.flips = []
        self.credit_hold = [set() for _ in range(AGENTS)]
        self.srsp_held = [None] * AGENTS
        self.bypass = []  # (agent, channel): the next such flit goes past the reference model
        self.range_pages = (0, PAGE_MASK)
        self.hold_b = False
        self.allowed = []  # [agent, text, count]: port errors that a test causes on purpose
        self.ups = [[] for _ in range(AGENTS)]  # cycles at which each link came up
        self.downs = [[] for _ in range(AGENTS)]  # (cycle, reason) of each link loss
        self.shown = {"mem_r": None, "mem_b": None}  # memory beat on the pins in the last cycle
        self.allowed_seen = []
        self.handshakes = {"r": [], "b": []}  # cycles of the R and B handshakes
        super().__init__(*args, **options)
        if not model:
            self.model = NullModel()
        memory_r, memory_b = self.memory.on_r, self.memory.on_b

        def on_r(now, *rest):
            self.handshakes["r"].append(now)
            memory_r(now, *rest)

        def on_b(now, *rest):
            self.handshakes["b"].append(now)
            memory_b(now, *rest)

        self.memory.on_r, self.memory.on_b = on_r, on_b

    # HOOKS ON EACH LINK
    def _wrap(self, a, port):
        super()._wrap(a, port)
        self.lock_clients[a] = client = LockClient(self, a)
        core_rsp, core_dato, core_lost, core_up = port.on_rsp, port.on_dato, port.on_lost, port.on_up

        def on_rsp(now, msg):
            if msg.op == OP_LOCK_GRANT:
                self.flit_log.append((now, a, "rsp", msg))
                self.progress += 1
                self.locks.grant(now, a, msg)
                client.on_grant(now, msg)
            elif self.refused.handles(a, msg.txn):
                self.flit_log.append((now, a, "rsp", msg))
                self.progress += 1
                self.refused.rsp(now, a, msg)
                self.agents[a].txns.give(msg.txn)
            else:
                core_rsp(now, msg)

        def on_dato(now, txn, beat, err, half, dpar):
            if self.refused.handles(a, txn):
                self.flit_log.append((now, a, "dato", (txn, beat, err)))
                self.progress += 1
                self.refused.dato(now, a, txn, beat, err, half)
                if not self.refused.handles(a, txn):
                    self.agents[a].txns.give(txn)
            else:
                core_dato(now, txn, beat, err, half, dpar)

        def on_lost(now, reason):
            self.downs[a].append((now, reason))
            if not self.in_reset:
                if reason == "acknowledge fell":
                    self.locks.link_down(now, a)
                else:
                    self.pending_inputs.append(lambda: self.locks.link_down(now, a))
            self.refused.link_down(a)
            client.lost()
            if self.srsp_held[a] is not None:
                self.srsp_held[a].clear()
            core_lost(now, reason)

        def on_up(now):
            self.ups[a].append(now)
            self.progress += 1
            self.locks.link_up(a)
            core_up(now)

        port.on_rsp, port.on_dato, port.on_lost, port.on_up = on_rsp, on_dato, on_lost, on_up
        transmit = port.transmit

        def gated_transmit(now):
            held = self.srsp_held[a]
            if held is not None:
                held.extend(port.srsp_q)
                port.srsp_q.clear()
            drive = transmit(now)
            if drive["dati"] is not None:
                self._flip_beat(now, a, drive)
            for pool in self.credit_hold[a]:
                if drive[f"{pool}_crd"]:
                    drive[f"{pool}_crd"] = 0
                    port.owed[pool] += 1
                    port.home_held[pool] -= 1
            return drive

        port.transmit = gated_transmit

    # INPUTS TO THE MODELS
    def _record_input(self, cycle, a, channel, what):
        if (a, channel) in self.bypass:
            self.bypass.remove((a, channel))
            self.flit_log.append((cycle, a, channel, what))
            return
        if channel == "req":
            msg = decode(what)[0]
            if msg.op in (OP_LOCK, OP_UNLOCK):
                self.flit_log.append((cycle, a, channel, what))

                def feed():
                    if self.model_down[a] is None or self.model_down[a] > cycle:
                        self.locks.arrive(cycle, a, msg)

                self.pending_inputs.append(feed)
                return
            if msg.op in COHERENT_OPS and self.refuses(msg.line):
                self.flit_log.append((cycle, a, channel, what))
                self.refused.expect(cycle, a, msg)
                return
        super()._record_input(cycle, a, channel, what)

    def refuses(self, line):
        base, limit = self.range_pages
        return not base <= page(line) <= limit or in_window(line, self.locks.window)

    # OUTPUTS
    def _outputs(self, now, read):
        super()._outputs(now, read)
        self.faults.sample(now, read, self.in_reset)

    # DRIVE, WITH FLIPS AND HOLDS
    def _drive(self, cycle):
        drive = super()._drive(cycle)
        if self.hold_b and self.memory.drive["bvalid"]:
            self.memory.drive["bvalid"] = 0
            drive["m_bvalid_i"] = 0
        for flip in self.flips:
            if flip["cycle"] is None and not self.in_reset:
                self._flip(cycle, flip, drive)
            elif flip.get("key") is not None and self._beat_key(flip["channel"]) == flip["key"]:
                self._overlay(flip, drive)
        for channel, valid in (("mem_r", "rvalid"), ("mem_b", "bvalid")):
            self.shown[channel] = self._beat_key(channel) if self.memory.drive[valid] else None
        return drive

    def _overlay(self, flip, drive):
        field, bit = flip["field"]
        drive[MEM_PINS[field]] = self.memory.drive[field] ^ 1 << bit

    def _beat_key(self, channel):
        if channel == "mem_r":
            read = self.memory.current_read
            return None if read is None else (id(read), read["next"])
        return self.memory.b_queue[0][0] if self.memory.b_queue else None

    def flip_pin(self, channel, bit, agent=0):
        """Flips one bit of the next transfer on channel (payload bits first, then parity).

        The reference model sees a flipped DAT in data or data parity bit, and the unflipped transfer
        otherwise: a flit or beat with a bad header is dropped by the home with the link that sent it.
        """
        assert pin_field(channel, bit) is not None, f"bit {bit} is past the end of {channel}"
        flip = {"channel": channel, "agent": agent, "bit": bit, "cycle": None}
        self.flips.append(flip)
        return flip

    def _flip_beat(self, now, a, drive):
        """Flips of DAT in data or data parity act before the reference model sees the beat (H10)."""
        for flip in self.flips:
            if flip["cycle"] is None and flip["channel"] == "dati" and flip["agent"] == a:
                field, bit = pin_field("dati", flip["bit"])
                if field in ("data", "dpar"):
                    hdr, hpar, data, dpar = drive["dati"]
                    if field == "data":
                        data ^= 1 << bit
                    else:
                        dpar ^= 1 << bit
                    drive["dati"] = (hdr, hpar, data, dpar)
                    flip["cycle"] = now
                    flip["field"] = (field, bit)
                    return

    def _flip(self, cycle, flip, drive):
        channel, a = flip["channel"], flip["agent"]
        field, bit = pin_field(channel, flip["bit"])
        if channel in ("req", "srsp", "dati"):
            if not (drive[f"agent_{channel}_valid_i"] >> a) & 1:
                return
            widths = dict(PIN_FIELDS[channel])
            pin = f"agent_{channel}_{field}_i"
            drive[pin] ^= 1 << (a * widths[field] + bit)
        else:
            mem = self.memory.drive
            valid = "rvalid" if channel == "mem_r" else "bvalid"
            # A beat held over from the last cycle was already on the pins unflipped.
            if not mem[valid] or self._beat_key(channel) == self.shown[channel]:
                return
            if field in ("rdata", "rdata_par"):
                # The memory model holds the flipped data until the handshake, and reports it as sent.
                mem[field] ^= 1 << bit
                drive[MEM_PINS[field]] = mem[field]
            else:
                # A control flip stays on the pins while the beat waits, and the memory model keeps
                # the beat it meant to send.
                flip["key"] = self._beat_key(channel)
                flip["field"] = (field, bit)
                self._overlay(flip, drive)
        flip["cycle"] = cycle
        flip["field"] = (field, bit)

    # REFERENCE MODEL STATE AT RESET OF THE HOME
    def home_reset(self):
        super().home_reset()
        self.locks = LockModel(AGENTS)
        self.range_pages = (0, PAGE_MASK)
        self.refused = ErrorAnswers()

    # CHECKS
    def allow(self, agent, text, count=1):
        """Up to count errors of agent's port (or "memory") containing text are expected on purpose."""
        entry = [agent, text, count]
        self.allowed.append(entry)
        return entry

    def all_errors(self):
        for port in self.ports:
            kept = []
            for error in port.errors:
                entry = next((e for e in self.allowed if e[0] == port.index and e[2] > 0 and e[1] in error), None)
                if entry is None:
                    kept.append(error)
                else:
                    entry[2] -= 1
                    self.allowed_seen.append(error)
            port.errors[:] = kept
        kept = []
        for error in self.memory.errors:
            entry = next((e for e in self.allowed if e[0] == "memory" and e[2] > 0 and e[1] in error), None)
            if entry is None:
                kept.append(error)
            else:
                entry[2] -= 1
                self.allowed_seen.append(error)
        self.memory.errors[:] = kept
        found = super().all_errors() + self.locks.errors + self.refused.errors + self.faults.errors
        for client in self.lock_clients.values():
            found += client.errors
        return found

    def idle(self):
        return super().idle() and all(client.idle() for client in self.lock_clients.values()) and \
            not self.refused.open

    def final(self):
        super().final()
        self.locks.final(self.cycle)
        for record in self.refused.open.values():
            self.errors.append(f"cycle {self.cycle}: refused {op_name(record['op'])} of {record['line']:#x} from "
                               f"agent {record['agent']} never answered")

    # REGISTER ACCESS WITH STROBES
    def _apb_drive(self, cycle, drive):
        drive.update(psel_i=0, penable_i=0, pwrite_i=0, paddr_i=0, pwdata_i=0, pstrb_i=0, pprot_i=0)
        if not self.apb_queue or self.in_reset:
            return
        access = self.apb_queue[0]
        if access["phase"] == 0:
            access["phase"] = 1
            access["start"] = cycle
        elif access["phase"] == 1:
            access["phase"] = 2
            access["cycle"] = cycle
        strb = access.get("strb", 0xF) if access["write"] else 0
        drive.update(psel_i=1, penable_i=int(access["phase"] == 2), pwrite_i=int(access["write"]),
                     paddr_i=access["addr"], pwdata_i=access["data"], pstrb_i=strb, pprot_i=access.get("prot", 0))


class ExtEnv(HnEnv):
    """HnEnv on an ExtCore, with register access and fault helpers."""

    def __init__(self, dut, seed=1, model=True, **options):
        super().__init__(dut, seed=seed, **options)
        self.core = ExtCore(seed=seed, model=model, **options)

    @property
    def faults(self):
        return self.core.faults

    @property
    def locks(self):
        return self.core.locks

    def client(self, agent):
        return self.core.lock_clients[agent]

    # REGISTERS
    async def access(self, addr, data=0, write=False, strb=0xF, prot=0):
        record = self.core.apb(addr, data, write)
        record["strb"], record["prot"] = strb, prot
        await self.wait_for(lambda: record["done"] or record not in self.core.apb_queue, 20,
                            f"APB access to {addr:#05x}")
        return record

    async def read(self, addr):
        record = await self.access(addr)
        assert not record["slverr"], f"read of {addr:#05x} answered with PSLVERR"
        return record["rdata"]

    async def write(self, addr, data, strb=0xF):
        record = await self.access(addr, data, write=True, strb=strb)
        assert not record["slverr"], f"write of {data:#x} to {addr:#05x} answered with PSLVERR"
        return record

    async def reg(self, name):
        return await self.read(REG[name])

    async def set_reg(self, name, value):
        return await self.write(REG[name], value)

    async def set_lock_window(self, base_page, limit_page):
        await self.set_reg("LOCK_BASE", base_page)
        await self.set_reg("LOCK_LIMIT", limit_page)
        await self.cycles(2)
        self.core.locks.set_window(base_page, limit_page)

    async def set_range(self, base_page, limit_page):
        await self.set_reg("RANGE_BASE", base_page)
        await self.set_reg("RANGE_LIMIT", limit_page)
        await self.cycles(2)
        self.core.range_pages = (base_page & PAGE_MASK, limit_page & PAGE_MASK)

    async def clear_faults(self):
        await self.set_reg("FAULT_STATUS", 0xFFFF_FFFF)
        await self.cycles(3)

    async def arm(self, point, bit, agent=0):
        value = (1 << 31) | (agent & 0xF) << 24 | (bit & 0x1FF) << 8 | (point & 0xF)
        record = await self.write(REG["INJ_CTRL"], value)
        return record["cycle"]

    async def finish(self):
        stats = await super().finish()
        if self.core.allowed_seen:
            self.log.info("errors caused on purpose and allowed: %s", self.core.allowed_seen)
        return stats

    # FAULTS
    async def wait_fault(self, code, since, limit=200):
        await self.wait_for(lambda: self.faults.first(code, since) is not None, limit,
                            f"fault code {code} on fault_event_o")
        return self.faults.first(code, since)

    # REQUESTS ANSWERED WITH ERROR STATUS
    def send_refused(self, agent, op, line):
        """A coherent request that the home must refuse; returns its txn."""
        txn = self.core.agents[agent].txns.take()
        self.core.ports[agent].send_req(Msg(op, txn=txn, addr=line))
        return txn

    async def step(self):
        await RisingEdge(self.clk)
        self.check()


def srsp_hold(core, agent):
    """From now on the agent's snoop responses wait until srsp_release()."""
    if core.srsp_held[agent] is None:
        core.srsp_held[agent] = deque()


def srsp_release(core, agent):
    held = core.srsp_held[agent]
    core.srsp_held[agent] = None
    if held:
        core.ports[agent].srsp_q.extendleft(reversed(held))
