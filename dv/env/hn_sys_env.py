from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from dv.env.env import CLK_NS, X1Env
from dv.env.hn_core import AGENTS, BRIDGE, HnCore
from dv.model.checkers import WriteCheckers
from dv.model.hn_agents import CRD_MAX, AgentPort
from dv.model.hn_flit import (
    FLIT_BYTES,
    HALF_BYTES,
    OP_GRANT,
    OP_RELEASE,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    READ_OPS,
    RELEASE_OPS,
    bad_parity_bytes,
    decode,
    decode_dat_hdr,
    describe,
)
from dv.model.hn_home import HnModel, ModelLimit
from dv.model.home import WriteRecord

LINK_UP_LIMIT = 2000  # cycles from reset release to every acknowledge high (reset walk of 1,040)
RELINK_LIMIT = 20000  # cycles for a link to come back after a drop (walk bound of 8,240 plus drain)
PAGE_BYTES = 4096
HN_FAULT_STATUS = 0x030  # the home's register
READ_TXN = 256  # offset of the bridge's read-once numbers in the model
DROP_WINDOW = 64  # cycles after a link-down in which its release-class messages may still be decided
GRACE = 2  # cycles after the acknowledge falls in which the bridge may still show a flit or pulse

# Pins of agent 0 on the home's side, as read from the bridge's wires: (bridge port, width)
AGENT0_OUT = {
    "agent_link_ack_o": ("fab_link_ack_i", 1),
    "agent_req_crd_o": ("fab_req_crd_i", 2),
    "agent_dati_crd_o": ("fab_dato_crd_i", 1),
    "agent_srsp_crd_o": ("fab_srsp_crd_i", 1),
    "agent_snp_valid_o": ("fab_snp_valid_i", 1),
    "agent_snp_flit_o": ("fab_snp_flit_i", 256),
    "agent_snp_par_o": ("fab_snp_par_i", FLIT_BYTES),
    "agent_rsp_valid_o": ("fab_rsp_valid_i", 1),
    "agent_rsp_flit_o": ("fab_rsp_flit_i", 256),
    "agent_rsp_par_o": ("fab_rsp_par_i", FLIT_BYTES),
    "agent_dato_valid_o": ("fab_dati_valid_i", 1),
    "agent_dato_hdr_o": ("fab_dati_hdr_i", 16),
    "agent_dato_hpar_o": ("fab_dati_hpar_i", 2),
    "agent_dato_data_o": ("fab_dati_data_i", 256),
    "agent_dato_dpar_o": ("fab_dati_dpar_i", HALF_BYTES),
}
AGENT_IN_WIDTH = {
    "agent_req_valid_i": 1, "agent_req_flit_i": 256, "agent_req_par_i": FLIT_BYTES,
    "agent_dati_valid_i": 1, "agent_dati_hdr_i": 16, "agent_dati_hpar_i": 2, "agent_dati_data_i": 256,
    "agent_dati_dpar_i": HALF_BYTES, "agent_srsp_valid_i": 1, "agent_srsp_flit_i": 256,
    "agent_srsp_par_i": FLIT_BYTES, "agent_snp_crd_i": 1, "agent_rsp_crd_i": 1, "agent_dato_crd_i": 1,
    "agent_link_req_i": 1,
}


# REFERENCE MODEL WITH THE BRIDGE'S WRITE RECORDS
class SysModel(HnModel):
    """The home's reference model, which also reports each write-ack to the bridge as a write record.

    The bridge numbers its get-ownerships by write tracker and its read-onces by read tracker, so one
    txn can be open twice, once per kind. Its read-onces are therefore kept under txn + 256, which the
    model's messages show. stop() ends the checking for a test that drives the home outside what the
    model covers.
    """

    def __init__(self, num_agents, initial, on_record):
        super().__init__(num_agents, initial)
        self.on_record = on_record
        self.stopped = None

    def stop(self, cycle):
        self.stopped = cycle

    def req(self, cycle, agent, msg):
        if self.stopped is not None:
            return
        if agent == BRIDGE and msg.op in READ_OPS:
            msg = replace(msg, txn=msg.txn + READ_TXN)
        super().req(cycle, agent, msg)

    def dato(self, cycle, agent, txn, beat, err, half, dpar):
        if self.stopped is not None:
            return
        if agent == BRIDGE:
            txn += READ_TXN
        super().dato(cycle, agent, txn, beat, err, half, dpar)

    def rsp(self, cycle, agent, msg):
        rel = None
        if agent == BRIDGE and msg.op == OP_WR_ACK and self.ack_queue[agent]:
            rel = self.rels[self.ack_queue[agent][0]]
        if self.stopped is None:
            super().rsp(cycle, agent, msg)
        elif rel is not None:
            # The bridge's write-acks still make records, so its checkers go on.
            self.ack_queue[agent].popleft()
        if rel is not None:
            self.on_record(cycle, rel, msg)


def _stoppable(name):
    method = getattr(HnModel, name)

    def call(self, *args, **kwargs):
        if self.stopped is None:
            return method(self, *args, **kwargs)
        return None

    return call


for _name in ("dati", "srsp", "snp", "mem_ar", "mem_r", "mem_aw", "mem_w", "mem_b", "link_down",
              "check_copies", "final"):
    setattr(SysModel, _name, _stoppable(_name))


# AGENT 0: THE BRIDGE'S LINK, WATCHED
class WatchedPort(AgentPort):
    """The home's link to the bridge, watched from both sides.

    What the home sends goes through AgentPort.receive, so its credits, parity and the handshake are
    checked as for a CPU. What the bridge sends is taken from the wires by watch_link() and
    watch_inputs() instead of being generated.
    """

    def __init__(self, seed):
        super().__init__(BRIDGE, seed)
        self.on_input = None  # (cycle, channel, message or beat) for what the bridge sends

    def transmit(self, now):
        return {"link_req": 0, "req": None, "dati": None, "srsp": None, "snp_crd": 0, "rsp_crd": 0, "dato_crd": 0}

    def watch_link(self, now, req):
        if req is None:
            self._error(now, "fab_link_req_o is X")
            req = 0
        if self.up and not req:
            self._lost(now, "request dropped")
        self.req = req

    def watch_inputs(self, now, pins, record):
        if not self.up:
            if now > self.down_cycle + GRACE and (pins["req_valid"] or pins["dati_valid"] or pins["srsp_valid"]):
                self._error(now, "the bridge sent a flit while its link was down")
            return
        for pool, name in (("snp", "snp_crd"), ("rsp", "rsp_crd"), ("dato", "dati_crd")):
            if pins[name]:
                self.home_held[pool] += 1
                if self.home_held[pool] > CRD_MAX:
                    self._error(now, f"the bridge granted more than {CRD_MAX} {pool} credits")
        if pins["req_valid"]:
            flit, parity = pins["req_flit"], pins["req_par"]
            msg, problems = decode(flit)
            self._bridge_flit(now, "req", msg, flit, parity, problems, "rel" if msg.op in RELEASE_OPS else "acq")
            record(now, BRIDGE, "req", flit)
        if pins["dati_valid"]:
            hdr, hpar, data, dpar = (pins[key] for key in ("dati_hdr", "dati_hpar", "dati_data", "dati_dpar"))
            (txn, beat, err), problems = decode_dat_hdr(hdr)
            self._spend_credit(now, "dati", "dati", f"DAT txn={txn} beat={beat}")
            if bad_parity_bytes(hdr, hpar, 2) or bad_parity_bytes(data, dpar, HALF_BYTES):
                self._error(now, f"bridge DAT txn={txn} beat={beat} has bad parity")
            for problem in problems:
                self._error(now, f"bridge DAT txn={txn}: {problem}")
            record(now, BRIDGE, "dati", (hdr, data, dpar))
            if self.on_input:
                self.on_input(now, "dato", (txn, beat, err))
        if pins["srsp_valid"]:
            flit, parity = pins["srsp_flit"], pins["srsp_par"]
            msg, problems = decode(flit)
            self._bridge_flit(now, "srsp", msg, flit, parity, problems, "srsp")
            record(now, BRIDGE, "srsp", flit)

    def _bridge_flit(self, now, channel, msg, flit, parity, problems, pool):
        self._spend_credit(now, pool, channel, f"{channel.upper()} {describe(msg)}")
        if bad_parity_bytes(flit, parity, FLIT_BYTES):
            self._error(now, f"bridge {channel.upper()} {describe(msg)} has bad parity")
        for problem in problems:
            self._error(now, f"bridge {channel.upper()} {describe(msg)}: {problem}")
        if self.on_input:
            self.on_input(now, channel, msg)

    def _spend_credit(self, now, pool, channel, what):
        if self.held[pool] <= 0:
            self._error(now, f"bridge sent {what} without a {pool} credit of the home")
            return
        self._spend(pool, channel)


class BridgeView:
    """Stands in for agent 0 in the home's environment and keeps the lines the bridge owns, as its flits tell."""

    def __init__(self, port, model_of):
        self.port = port
        self.index = BRIDGE
        self.model_of = model_of
        self.rate = 0.0
        self.errors = []
        self.completed = []
        self.owned = {}  # line -> cycle of its grant
        self.stats = {"grants": 0, "write_lines": 0, "releases": 0, "returned": 0, "pending": 0, "reads": 0}
        self.link_events = []  # (cycle, up)
        self.on_flit = []
        port.on_snp = self._home_flit("snp")
        port.on_rsp = self._home_flit("rsp")
        port.on_dato = self._home_beat
        port.on_lost = self._lost
        port.on_input = self._bridge_flit

    def _home_flit(self, channel):
        def seen(now, msg):
            if channel == "rsp" and msg.op == OP_GRANT and not msg.err:
                self.owned[msg.line] = now
                self.stats["grants"] += 1
            self._tell(now, channel, msg)

        return seen

    def _home_beat(self, now, txn, beat, err, half, dpar):
        if beat == 1:
            self.stats["reads"] += 1
        self._tell(now, "dati", (txn, beat, err))

    def _bridge_flit(self, now, channel, msg):
        if channel == "req" and msg.op in (OP_WR_LINE, OP_RELEASE):
            self.owned.pop(msg.line, None)
            self.stats["write_lines" if msg.op == OP_WR_LINE else "releases"] += 1
        elif channel == "srsp" and msg.op == OP_SNP_RSP:
            self.stats["pending" if msg.pending else "returned"] += 1
            if not msg.pending:
                self.owned.pop(msg.line, None)
        self._tell(now, channel, msg)

    def _lost(self, now, reason):
        self.owned.clear()
        self.link_events.append((now, False))
        self._tell(now, "link", False)

    def link_up(self, now):
        self.link_events.append((now, True))
        self._tell(now, "link", True)

    def _tell(self, now, channel, what):
        for callback in self.on_flit:
            callback(now, channel, what)

    def tick(self, now):
        pass

    def copies(self):
        return dict.fromkeys(self.owned, "M")

    def idle(self):
        model = self.model_of()
        open_reqs = any(key[0] == BRIDGE for key in model.open)
        snoops = any(key[0] == BRIDGE for key in model.snoops)
        return not (open_reqs or snoops or model.ack_queue[BRIDGE] or model.unpaired_rels[BRIDGE])


class HnSysCore(HnCore):
    """HnCore with agent 0 replaced by the bridge's RTL: its pins are read from the wires, never driven."""

    def __init__(self, seed=1, on_record=None, **options):
        super().__init__(seed=seed, bridge=False, **options)
        self.on_record = on_record
        self.model = SysModel(AGENTS, self.initial, self._record)
        self._hook_memory()
        port = WatchedPort(seed)
        self.ports[BRIDGE] = port
        self.agents[BRIDGE] = BridgeView(port, lambda: self.model)
        self._wrap(BRIDGE, port)
        up = port.on_up

        def on_up(now):
            up(now)
            self.agents[BRIDGE].link_up(now)

        port.on_up = on_up
        self.link_downs = []  # (cycle, agent) of every link that went down
        for agent, each in enumerate(self.ports):
            each.on_lost = self._note_down(agent, each.on_lost)
        self.mem_versions = {}  # line -> contents of memory after each write it took
        self.mem_b_log = []  # (cycle, write index, line, resp)
        memory_b = self.memory.on_b

        def on_b(now, index, resp):
            line = self.memory_line_of(index)
            self.mem_b_log.append((now, index, line, resp))
            if line is not None:
                self.mem_versions.setdefault(line, []).append(self.memory.line(line))
            memory_b(now, index, resp)

        self.memory.on_b = on_b
        self.aw_lines = []  # line of each memory write, in AW order
        memory_aw = self.memory.on_aw

        def on_aw(now, index, line):
            self.aw_lines.append((now, line))
            memory_aw(now, index, line)

        self.memory.on_aw = on_aw

    def _note_down(self, agent, lost):
        def on_lost(now, reason):
            self.link_downs.append((now, agent))
            lost(now, reason)

        return on_lost

    def memory_line_of(self, index):
        return self.aw_lines[index][1] if index < len(self.aw_lines) else None

    def _record(self, cycle, rel, msg):
        if self.on_record:
            self.on_record(cycle, rel, msg)

    def _outputs(self, now, read):
        if not self.in_reset:
            self.ports[BRIDGE].watch_link(now, read("fab_link_req_o"))
        super()._outputs(now, read)
        if self.in_reset:
            return
        pins = {"req_valid": read("fab_req_valid_o"), "dati_valid": read("fab_dato_valid_o"),
                "srsp_valid": read("fab_srsp_valid_o"), "snp_crd": read("fab_snp_crd_o"),
                "rsp_crd": read("fab_rsp_crd_o"), "dati_crd": read("fab_dati_crd_o")}
        unknown = [name for name, value in pins.items() if value is None]
        if unknown:
            self.errors.append(f"cycle {now}: bridge outputs unknown: {unknown}")
            return
        if pins["req_valid"]:
            pins.update(req_flit=read("fab_req_flit_o"), req_par=read("fab_req_par_o"))
        if pins["dati_valid"]:
            pins.update(dati_hdr=read("fab_dato_hdr_o"), dati_hpar=read("fab_dato_hpar_o"),
                        dati_data=read("fab_dato_data_o"), dati_dpar=read("fab_dato_dpar_o"))
        if pins["srsp_valid"]:
            pins.update(srsp_flit=read("fab_srsp_flit_o"), srsp_par=read("fab_srsp_par_o"))
        if None in pins.values():
            self.errors.append(f"cycle {now}: a bridge flit has unknown bits while valid")
            return
        self.ports[BRIDGE].watch_inputs(now, pins, self._record_input)

    def home_reset(self):
        super().home_reset()
        self.model.stopped = None
        self.aw_lines.clear()


# WHAT THE BRIDGE'S CHECKERS ASK OF THE HOME
class HomeView:
    """Answers the bridge environment's questions about the home from the reference model and memory.

    A write record is made for each write-ack to the bridge, in write-ack order, which is the order in
    which the home applied the bridge's write-lines (H7, H9). The record is "applied" for a write-ack
    without error status. By then memory has answered the write.
    """

    def __init__(self, core):
        self.core = core
        self.on_write = []
        self.log = []
        self.errors = []
        core.on_record = self._record

    def _record(self, cycle, rel, msg):
        if msg.err:
            status = "stale" if rel.stale_pred else "failed"
        else:
            status = "applied"
        data = rel.data if None not in rel.halves else bytes(64)
        record = WriteRecord(cycle=cycle, agent=rel.agent, line=rel.line, mask=rel.mask, data=data,
                             domain=rel.domain, seq=rel.seq, ordered=rel.ordered, txn=rel.txn, status=status)
        record.rel_id = rel.id
        self.log.append(record)
        for callback in self.on_write:
            callback(record)

    def read_line(self, addr):
        return self.core.memory.line(addr - addr % 64)

    def owned_lines(self, agent=BRIDGE):
        found = set(self.core.agents[BRIDGE].owned) if agent == BRIDGE else set()
        model = self.core.model
        for line, lines in model.lines.items():
            if not lines.broken and self._settled_owner(lines) == agent:
                found.add(line)
        return sorted(found)

    @staticmethod
    def _settled_owner(lines):
        """The owner in every state the line can settle in, or None."""
        try:
            states = lines.forced(lines.states)
        except ModelLimit:
            return None
        agents = range(len(lines.reqs))
        owners = {s.owner for s in states
                  if s.active is None and all(s.started[a] == len(lines.reqs[a]) for a in agents)
                  and all(s.applied[a] == len(lines.rels[a]) for a in agents)}
        return owners.pop() if len(owners) == 1 else None

    def pending(self, agent=BRIDGE):
        model = self.core.model
        return {"txns": [key for key in model.open if key[0] == agent],
                "snoops": [key for key in model.snoops if key[0] == agent],
                "release": list(model.ack_queue[agent]) + list(model.unpaired_rels[agent])}

    def idle(self, agent=BRIDGE):
        return not any(self.pending(agent).values())


# THE LINK'S WATCHER IN PLACE OF THE BRIDGE'S FABRIC AGENT
class SysLink:
    def __init__(self, core):
        self.core = core
        self.on_flit = core.agents[BRIDGE].on_flit
        self.agent = BRIDGE

    @property
    def up(self):
        return self.core.ports[BRIDGE].up


class SysFabric:
    """Runs the home's environment once per cycle and offers what X1Env uses of its fabric agent."""

    def __init__(self, dut, core, period_ns=CLK_NS):
        self.dut = dut
        self.core = core
        self.period_ps = round(period_ns * 1000)
        self.link = SysLink(core)
        self.cpus = []
        self.task = None
        self.cycle = 0
        self.handles = {}
        self.driven = {}
        self.fault_events = []  # (cycle, code) of the home
        self.seen_errors = 0

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self.task

    def now(self):
        return int(get_sim_time(unit="ps")) // self.period_ps

    def add_cpu(self, cpu):
        self.cpus.append(cpu)

    async def link_up(self, timeout_cycles=RELINK_LIMIT):
        await self.wait_for(lambda: self.link.up, max(timeout_cycles, RELINK_LIMIT), "bridge link up")

    async def wait_for(self, condition, timeout_cycles=100000, what="condition"):
        for _ in range(timeout_cycles):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not reached after {timeout_cycles} cycles")

    async def wait_idle(self, timeout_cycles=20000):
        await self.wait_for(self.core.idle, timeout_cycles, "home idle")

    def errors(self):
        return self.core.all_errors()

    def check(self):
        errors = self.errors()
        if errors:
            raise AssertionError(f"{len(errors)} errors, first ones:\n" + "\n".join(e[:3000] for e in errors[:6]))

    def _read(self, name):
        source = AGENT0_OUT.get(name)
        if source is None:
            return self._pin(name)
        others, own = self._pin(name), self._pin(source[0])
        if others is None or own is None:
            return None
        return others << source[1] | own

    def _pin(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        try:
            return int(handle.value)
        except ValueError:
            return None

    def _drive(self, drive):
        for name, value in drive.items():
            width = AGENT_IN_WIDTH.get(name)
            if width is not None:
                value >>= width
            if self.driven.get(name) != value:
                handle = self.handles.get(name)
                if handle is None:
                    handle = self.handles[name] = getattr(self.dut, name)
                handle.value = value
                self.driven[name] = value

    def drive_idle(self):
        for name in list(AGENT_IN_WIDTH) + ["m_awready_i", "m_wready_i", "m_arready_i", "m_bvalid_i", "m_bid_i",
                                            "m_bresp_i", "m_bpar_i", "m_rvalid_i", "m_rid_i", "m_rdata_i",
                                            "m_rresp_i", "m_rlast_i", "m_rdata_par_i", "m_rctl_par_i", "paddr_i",
                                            "psel_i", "penable_i", "pwrite_i", "pwdata_i", "pstrb_i", "pprot_i"]:
            getattr(self.dut, name).value = 0
            self.driven[name] = 0

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            now = self.now()
            self.cycle = now
            self.core.cycle = now
            if not self.core.in_reset and self._pin("hn_fault_event_o"):
                self.fault_events.append((now, self._pin("hn_fault_code_o")))
            self._drive(self.core.step(self._read))
            count = len(self.core.all_errors())
            if count > self.seen_errors:
                self.seen_errors = count
                self.check()


class HnSysEnv(X1Env):
    """The bridge's environment (AXI, APB, bridge model and write checkers) on a real home node.

    Agent 0 of the home is the bridge. Agents 1 to 3 are CPU models, and the home's memory is an AXI
    model, both from the home's environment, whose reference model also watches the bridge's link.
    """

    def __init__(self, dut, seed=1, lines=(), cpu_rate=0.0, backpressure=0.3, gaps=0.2, core_options=None):
        super().__init__(dut, seed=seed, backpressure=backpressure, gaps=gaps)
        self.core = HnSysCore(seed=seed, lines=lines, cpu_rate=cpu_rate, **(core_options or {}))
        self.home = HomeView(self.core)
        self.fabric = SysFabric(dut, self.core)
        self.checkers = WriteCheckers(self.home, data_bytes=self.data_bytes, ports=1, translate=self.model.translate)
        self.fabric.link.on_flit.append(self.corners._flit)
        self.line_versions = self.core.mem_versions
        self.hn_expected_faults = set()
        self.hn_allowed_faults = set()
        self.hn_after_drop_faults = set()  # allowed within DROP_WINDOW cycles after a link went down
        self.hn_apb_limit = 200

    # SHORTCUTS
    def cpu(self, agent):
        return self.core.agents[agent]

    def port(self, agent):
        return self.core.ports[agent]

    # BRING-UP AND RESET
    async def start(self, reset_cycles=8, link=True):
        dut = self.dut
        self.clock_task = Clock(dut.clk, CLK_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.hn_rst_n.value = 0
        dut.clear_flags.value = 1
        self._drive_injection_idle()
        for name in ("awlock", "awcache", "awprot", "awqos", "arlock", "arcache", "arprot", "arqos"):
            getattr(dut, f"s_axi_{name}").value = 0
        self.fabric.drive_idle()
        self.core.cycle = self.core.last_progress = self.fabric.now()
        self.core.begin_reset()
        self.fabric.start()
        self._set_pauses()
        await RisingEdge(dut.clk)
        dut.clear_flags.value = 0
        await ClockCycles(dut.clk, reset_cycles)
        dut.rst_n.value = 1
        dut.hn_rst_n.value = 1
        await RisingEdge(dut.clk)
        self.core.end_reset()
        self.in_reset = False
        self.last_progress = self.fabric.now()
        self.monitor_task = cocotb.start_soon(self._monitor())
        if link:
            await self.wait_links()

    async def wait_links(self, limit=LINK_UP_LIMIT, agents=range(AGENTS)):
        await self.fabric.wait_for(lambda: all(self.core.ports[a].up for a in agents), limit, "every link up")

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, condition, limit, what):
        await self.fabric.wait_for(condition, limit, what)

    async def reset_home(self, cycles=4):
        """Reset of the home alone: every agent loses its link, memory keeps what it was given."""
        self.core.begin_reset()
        self.dut.hn_rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.core.home_reset()
        self.dut.hn_rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.core.end_reset()

    # HOME REGISTERS
    async def hn_reg(self, addr, data=0, write=False, slverr=False):
        access = self.core.apb(addr, data, write)
        await self.fabric.wait_for(lambda: access["done"], self.hn_apb_limit, f"home APB access to {addr:#05x}")
        if bool(access["slverr"]) != slverr:
            self.error(f"home APB {'write' if write else 'read'} of {addr:#05x} answered PSLVERR {access['slverr']}")
        return access["rdata"]

    # STIMULUS
    @staticmethod
    def _length(rng, line, choices):
        """A burst length from choices that keeps a burst from line inside its 4 KiB page."""
        room = (PAGE_BYTES - line % PAGE_BYTES) // 32
        return rng.choice([length for length in choices if length <= room])

    def random_write(self, rng, lines, ids):
        """A burst of one, two or four full or partial beats from one of lines, on one of ids."""
        line = rng.choice(lines)
        length = self._length(rng, line, (1, 2, 2, 4))
        addr = line + 32 * rng.randrange(2) if length == 1 else line
        strobes = [rng.choice((0xFFFFFFFF, rng.getrandbits(32) | 1)) for _ in range(length)]
        return self.write(awid=rng.choice(ids), addr=addr, length=length, size=5, strobes=strobes)

    def random_read(self, rng, lines, ids):
        line = rng.choice(lines)
        return self.read(arid=rng.choice(ids), addr=line, length=self._length(rng, line, (1, 2, 4)), racy=True)

    # END OF TEST
    def check_domain_order_at_memory(self):
        """Lines of one ordered domain reach memory in AW order: their memory writes are in that order."""
        write_of = {}
        for write in self.core.model.writes:
            if len(write.rels) == 1:
                write_of[next(iter(write.rels))] = write.index
        checked = 0
        for key, chain in self.checkers.domains.items():
            last, last_piece = -1, None
            for piece in chain:
                record = piece.record
                if piece.burst.abandoned or record is None or record.status != "applied":
                    continue
                index = write_of.get(getattr(record, "rel_id", None))
                if index is None:
                    continue
                if index < last:
                    self.error(f"{piece} reached memory in write {index}, before the earlier {last_piece} "
                               f"(write {last}) of domain {key}")
                last, last_piece = max(last, index), piece
                checked += 1
        return checked

    def check_home_faults(self):
        for cycle, code in self.fabric.fault_events:
            after_drop = any(0 <= cycle - down <= DROP_WINDOW for down, _ in self.core.link_downs)
            if code in self.hn_after_drop_faults and after_drop:
                continue
            if code not in self.hn_expected_faults | self.hn_allowed_faults:
                self.error(f"home fault {code} reported at cycle {cycle}")
        seen = {code for _, code in self.fabric.fault_events}
        for code in self.hn_expected_faults - seen:
            self.error(f"home fault {code} was expected and not reported")

    async def finish_system(self, drain_limit=60000, check_status=True, check_memory=False):
        """Every AXI transaction answered, every agent idle and written back, then every check."""
        await self.wait_all(timeout_cycles=drain_limit)
        self.core.stop_traffic()
        await self.fabric.wait_for(self.core.idle, drain_limit, "every agent and the memory idle")
        self.core.write_back_all()
        await self.fabric.wait_for(self.core.idle, drain_limit, "every write-back done")
        await ClockCycles(self.dut.clk, 32)
        self.core.final()
        ordered = self.check_domain_order_at_memory()
        memory_checked = self.check_memory() if check_memory else 0
        self.check_home_faults()
        if check_status:
            status = await self.hn_reg(HN_FAULT_STATUS)
            expected = 0
            for code in self.hn_expected_faults:
                expected |= 1 << code
            allowed = expected
            for code in self.hn_allowed_faults | self.hn_after_drop_faults:
                allowed |= 1 << code
            if status & ~allowed or expected & ~status:
                self.error(f"home FAULT_STATUS {status:#010x}, expected {expected:#010x}")
        stats = self.core.summary()
        stats["ordered_lines_at_memory"] = ordered
        stats["memory_lines_checked"] = memory_checked
        stats["write_checkers"] = self.checkers.summary()
        self.log.info("system summary: %s", stats)
        await self.finish(check_status=check_status)
        return stats

