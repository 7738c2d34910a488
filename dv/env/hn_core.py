from dv.model.hn_agents import HOME_POOLS, AgentPort, BridgeAgent, CpuAgent
from dv.model.hn_flit import (
    FLIT_BYTES,
    HALF_BYTES,
    OP_SNP_INV,
    bad_parity_bytes,
    decode,
    decode_dat_hdr,
    describe,
    initial_line,
)
from dv.model.hn_home import HnModel, check_single_writer
from dv.model.hn_memory import AxiMemory

AGENTS = 4
BRIDGE = 0
FLIT_BITS = 256
RESET_WALK = 1024  # the reset walk writes one set per cycle, so no acknowledge rises sooner
HANG_CYCLES = 5000  # cycle watchdog: no answer, write-ack or memory beat for this long with work open

AGENT_OUT = {
    "snp": ("agent_snp_valid_o", "agent_snp_flit_o", "agent_snp_par_o"),
    "rsp": ("agent_rsp_valid_o", "agent_rsp_flit_o", "agent_rsp_par_o"),
    "dato": ("agent_dato_valid_o", "agent_dato_hdr_o", "agent_dato_hpar_o", "agent_dato_data_o",
             "agent_dato_dpar_o"),
}
WIDTHS = {"flit": FLIT_BITS, "par": FLIT_BYTES, "hdr": 16, "hpar": 2, "data": 256, "dpar": HALF_BYTES}
MEM_OUT = ("awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos",
           "awaddr_par", "awctl_par", "wvalid", "wdata", "wstrb", "wlast", "wdata_par", "wstrb_par", "wlast_par",
           "bready", "arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos",
           "araddr_par", "arctl_par", "rready")
MEM_IN = {"awready": "m_awready_i", "wready": "m_wready_i", "arready": "m_arready_i", "bvalid": "m_bvalid_i",
          "bid": "m_bid_i", "bresp": "m_bresp_i", "bpar": "m_bpar_i", "rvalid": "m_rvalid_i", "rid": "m_rid_i",
          "rdata": "m_rdata_i", "rresp": "m_rresp_i", "rlast": "m_rlast_i", "rdata_par": "m_rdata_par_i",
          "rctl_par": "m_rctl_par_i"}
AGENT_IN = ("req_valid", "req_flit", "req_par", "dati_valid", "dati_hdr", "dati_hpar", "dati_data", "dati_dpar",
            "srsp_valid", "srsp_flit", "srsp_par", "snp_crd", "rsp_crd", "dato_crd", "link_req")
QUIET_IN_RESET = ("agent_req_crd_o", "agent_dati_crd_o", "agent_srsp_crd_o", "agent_snp_valid_o", "agent_rsp_valid_o",
                  "agent_dato_valid_o", "agent_link_ack_o", "m_awvalid_o", "m_wvalid_o", "m_arvalid_o", "m_bready_o",
                  "m_rready_o", "pready_o")
IDLE_PINS = {"link_ack": 0, "req_crd": 0, "dati_crd": 0, "srsp_crd": 0, "snp_valid": 0, "rsp_valid": 0,
             "dato_valid": 0}
OTHER_IN = ("paddr_i", "psel_i", "penable_i", "pwrite_i", "pwdata_i", "pstrb_i", "pprot_i")
AGENT_OFFLINE = 0x00C


def _slice(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def input_names():
    return [f"agent_{name}_i" for name in AGENT_IN] + list(MEM_IN.values()) + list(OTHER_IN)


class HnCore:
    """Four agent links (a bridge on agent 0, CPUs on 1 to 3), a memory and the reference model.

    step() takes the home's outputs of one cycle through read(port name) and returns the values of
    the home's inputs for the next cycle. Events reach the model in cycle order, the outputs of a
    cycle before its inputs. Nothing here depends on the simulator.
    """

    def __init__(self, seed=1, lines=(), cpu_rate=0.0, credit_stall=0.2, send_stall=0.1, mem_ready_stall=0.2,
                 mem_valid_stall=0.2, latency=40, interleave=0.1, bridge=True, grants=None, check_every=1,
                 reset_walk=RESET_WALK):
        self.seed = seed
        self.cycle = 0
        self.in_reset = True
        self.reset_release = None
        self.reset_entry = 0
        self.reset_walk = reset_walk
        self.check_every = check_every
        self.errors = []
        self.memory = AxiMemory(seed, self.initial, latency=latency, ready_stall=mem_ready_stall,
                                valid_stall=mem_valid_stall, interleave=interleave)
        self.model = HnModel(AGENTS, self.initial)
        self.ports = [AgentPort(a, seed, grants=grants, credit_stall=credit_stall, send_stall=send_stall)
                      for a in range(AGENTS)]
        self.agents = []
        for a, port in enumerate(self.ports):
            if a == BRIDGE and bridge:
                self.agents.append(BridgeAgent(port, seed))
            else:
                self.agents.append(CpuAgent(port, seed, lines=lines, rate=cpu_rate))
            self._wrap(a, port)
        self.model_down = [None] * AGENTS  # cycle from which the model ignores the agent's inputs
        self.pending_inputs = []  # events driven for the cycle now on the pins
        self.out_events = []
        self.in_events = []
        self.flit_log = []  # (cycle, agent, channel, message) for timing checks
        self.progress = 0
        self.last_progress = 0
        self.apb_queue = []  # register accesses: dict(addr, data, write, phase, done, rdata, slverr)
        self._hook_memory()

    def initial(self, line):
        return initial_line(self.seed, line)

    def _wrap(self, a, port):
        agent_snp, agent_rsp, agent_dato, agent_lost = port.on_snp, port.on_rsp, port.on_dato, port.on_lost

        def on_snp(now, msg):
            self.flit_log.append((now, a, "snp", msg))
            self.model.snp(now, a, msg)
            agent_snp(now, msg)

        def on_rsp(now, msg):
            self.flit_log.append((now, a, "rsp", msg))
            self.model.rsp(now, a, msg)
            self.progress += 1
            agent_rsp(now, msg)

        def on_dato(now, txn, beat, err, half, dpar):
            self.flit_log.append((now, a, "dato", (txn, beat, err)))
            self.model.dato(now, a, txn, beat, err, half, dpar)
            self.progress += 1
            agent_dato(now, txn, beat, err, half, dpar)

        def on_lost(now, reason):
            if not self.in_reset:
                if reason == "acknowledge fell":
                    self.model_down[a] = now
                    self.model.link_down(now, a)
                else:
                    self.model_down[a] = now
                    self.pending_inputs.append(lambda: self.model.link_down(now, a))
            agent_lost(now, reason)

        def on_up(now):
            self.model_down[a] = None

        port.on_snp, port.on_rsp, port.on_dato, port.on_lost, port.on_up = on_snp, on_rsp, on_dato, on_lost, on_up

    def _hook_memory(self):
        memory, model = self.memory, self.model

        def on_r(now, arid, beat, half, dpar, resp, last):
            self.in_events.append(lambda: model.mem_r(now, arid, beat, half, dpar, resp, last))
            self.progress += 1

        def on_b(now, index, resp):
            self.in_events.append(lambda: model.mem_b(now, index, resp))
            self.progress += 1

        memory.on_ar = lambda now, arid, line, snap: self.out_events.append(lambda: model.mem_ar(now, arid, line, snap))
        memory.on_aw = lambda now, index, line: self.out_events.append(lambda: model.mem_aw(now, index, line))
        memory.on_w = lambda now, index, mask, data: self.out_events.append(lambda: model.mem_w(now, index, mask, data))
        memory.on_r = on_r
        memory.on_b = on_b


    # STATE
    def idle(self):
        return all(agent.idle() for agent in self.agents) and self.memory.idle()

    def stop_traffic(self):
        for agent in self.agents:
            agent.rate = 0.0
        self.last_progress = self.cycle

    def write_back_all(self):
        """Every CPU gives up what it holds: owned lines are written back, shared ones dropped."""
        for agent in self.agents:
            if isinstance(agent, CpuAgent):
                for line in list(agent.cache):
                    if agent.cache[line][0] == "M":
                        agent.write_back(line)
                    else:
                        del agent.cache[line]

    def final(self):
        """End-of-test checks: the model's, and every credit back with the agent that was granted it."""
        self.model.final(self.cycle, self.memory.line)
        for port in self.ports:
            if not port.up:
                self.errors.append(f"cycle {self.cycle}: agent {port.index} link down at the end")
                continue
            for pool, count in HOME_POOLS.items():
                if port.held[pool] != count:
                    self.errors.append(f"cycle {self.cycle}: agent {port.index} holds {port.held[pool]} {pool} "
                                       f"credits when idle, the home grants {count}")

    def summary(self):
        stats = dict(self.model.stats)
        stats["cycles"] = self.cycle
        stats["mem"] = dict(self.memory.counts)
        stats["cpu"] = [agent.stats for agent in self.agents if isinstance(agent, CpuAgent)]
        if isinstance(self.agents[BRIDGE], BridgeAgent):
            stats["bridge"] = self.agents[BRIDGE].stats
        return stats

    def all_errors(self):
        found = list(self.errors) + self.model.errors + self.memory.errors
        for port, agent in zip(self.ports, self.agents):
            found += port.errors + agent.errors
        return found

    def check(self):
        errors = self.all_errors()
        if errors:
            raise AssertionError(f"{len(errors)} errors, first ones:\n" + "\n".join(e[:3000] for e in errors[:6]))

    # REGISTERS
    def apb(self, addr, data=0, write=True):
        """Queues one APB access; the returned record gets done, rdata and slverr."""
        access = {"addr": addr, "data": data, "write": write, "phase": 0, "done": False, "rdata": None,
                  "slverr": None}
        self.apb_queue.append(access)
        return access

    def _apb_outputs(self, now, read):
        if not self.apb_queue or self.apb_queue[0]["phase"] != 2:
            return
        access = self.apb_queue[0]
        if read("pready_o") == 1:
            access.update(done=True, rdata=read("prdata_o"), slverr=read("pslverr_o"))
            self.apb_queue.pop(0)
        elif now - access["start"] > 2:
            self.errors.append(f"cycle {now}: APB access to {access['addr']:#05x} got no PREADY, but the port "
                               f"inserts no wait states")
            self.apb_queue.pop(0)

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
        drive.update(psel_i=1, penable_i=int(access["phase"] == 2), pwrite_i=int(access["write"]),
                     paddr_i=access["addr"], pwdata_i=access["data"], pstrb_i=0xF if access["write"] else 0)

    # RESET
    def begin_reset(self):
        self.in_reset = True
        self.reset_entry = self.cycle

    def home_reset(self):
        """The home was reset: every transaction is gone and memory keeps what it was given."""
        self.memory.home_reset()
        self.model.home_reset(self.cycle, self.memory.snapshot())
        self.model_down = [None] * AGENTS

    def end_reset(self):
        self.in_reset = False
        self.reset_release = self.cycle

    # ONE CYCLE
    def step(self, read):
        """read(port) gives the home's output of the cycle that just ended, None where unknown."""
        now = self.cycle
        self.cycle += 1
        # The cycle in which the reset falls is not checked: its outputs may come from the last edge.
        if self.in_reset and now > self.reset_entry:
            for name in QUIET_IN_RESET:
                value = read(name)
                if value != 0:
                    self.errors.append(f"cycle {now}: {name} is {value} while rst_ni is low")
        self._outputs(now, read)
        for event in self.in_events:
            event()
        self.in_events.clear()
        for event in self.pending_inputs:
            event()
        self.pending_inputs.clear()
        if not self.in_reset and now % self.check_every == 0:
            copies = {a: agent.copies() for a, agent in enumerate(self.agents)}
            check_single_writer(now, copies, self.errors)
            self.model.check_copies(now, copies)
        if self.progress:
            self.last_progress = now
            self.progress = 0
        elif now - self.last_progress > HANG_CYCLES and not self.idle():
            self.errors.append(f"cycle {now}: watchdog: no answer, write-ack or memory beat for {HANG_CYCLES} "
                               f"cycles with work open")
            self.last_progress = now
        return self._drive(now + 1)

    def _outputs(self, now, read):
        mem = {}
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            mem[name] = read(f"m_{name}_o")
        for prefix in ("aw", "w", "ar"):
            if mem[f"{prefix}valid"]:
                for name in MEM_OUT:
                    if name.startswith(prefix) and name != f"{prefix}valid":
                        mem[name] = read(f"m_{name}_o")
        unknown = [name for name, value in mem.items() if value is None]
        if unknown:
            if not self.in_reset:
                self.errors.append(f"cycle {now}: memory port outputs unknown: {unknown}")
            mem = {name: value or 0 for name, value in mem.items()}
        self.memory.receive(now, mem)
        self._apb_outputs(now, read)
        for event in self.out_events:
            event()
        self.out_events.clear()

        if self.in_reset:
            for port in self.ports:
                if port.up or port.ack_seen:
                    port.receive(now, IDLE_PINS)
            return
        pins = {"ack": read("agent_link_ack_o"), "req_crd": read("agent_req_crd_o"),
                "dati_crd": read("agent_dati_crd_o"), "srsp_crd": read("agent_srsp_crd_o")}
        for channel, names in AGENT_OUT.items():
            valid = read(names[0])
            pins[names[0]] = valid
            if valid:
                for name in names[1:]:
                    pins[name] = read(name)
        if pins["ack"] and self.reset_release is not None and now < self.reset_release + self.reset_walk:
            self.errors.append(f"cycle {now}: an acknowledge rose {now - self.reset_release} cycles after reset, "
                               f"before the {self.reset_walk}-cycle reset walk could end")
            self.reset_release = None
        for a, port in enumerate(self.ports):
            port.receive(now, self._agent_pins(now, pins, a))

    def _agent_pins(self, now, pins, a):
        ack = pins["ack"]
        got = {"link_ack": None if ack is None else (ack >> a) & 1}
        for name, width in (("req_crd", 2), ("dati_crd", 1), ("srsp_crd", 1)):
            value = pins[name]
            if value is None and self.ports[a].up:
                self.errors.append(f"cycle {now}: agent_{name}_o is unknown")
            got[name] = 0 if value is None else _slice(value, a, width)
        for channel, names in AGENT_OUT.items():
            valid = pins[names[0]]
            bit = None if valid is None else (valid >> a) & 1
            if bit is None and self.ports[a].up:
                self.errors.append(f"cycle {now}: {names[0]} is unknown")
            got[f"{channel}_valid"] = bit or 0
            for name in names[1:]:
                field = name.split("_")[-2]
                value = pins.get(name)
                got[f"{channel}_{field}"] = None if value is None or not bit else _slice(value, a, WIDTHS[field])
        return got

    # DRIVE
    def _drive(self, cycle):
        values = dict.fromkeys(AGENT_IN, 0)
        for a, (port, agent) in enumerate(zip(self.ports, self.agents)):
            if not self.in_reset:
                agent.tick(cycle)
            drive = port.transmit(cycle)
            values["link_req"] |= drive["link_req"] << a
            for pool in ("snp", "rsp", "dato"):
                values[f"{pool}_crd"] |= drive[f"{pool}_crd"] << a
            if drive["req"] is not None:
                flit, parity = drive["req"]
                values["req_valid"] |= 1 << a
                values["req_flit"] |= flit << (a * FLIT_BITS)
                values["req_par"] |= parity << (a * FLIT_BYTES)
                self._record_input(cycle, a, "req", flit)
            if drive["dati"] is not None:
                hdr, hpar, data, dpar = drive["dati"]
                values["dati_valid"] |= 1 << a
                values["dati_hdr"] |= hdr << (a * 16)
                values["dati_hpar"] |= hpar << (a * 2)
                values["dati_data"] |= data << (a * 256)
                values["dati_dpar"] |= dpar << (a * HALF_BYTES)
                self._record_input(cycle, a, "dati", (hdr, data, dpar))
            if drive["srsp"] is not None:
                flit, parity = drive["srsp"]
                values["srsp_valid"] |= 1 << a
                values["srsp_flit"] |= flit << (a * FLIT_BITS)
                values["srsp_par"] |= parity << (a * FLIT_BYTES)
                self._record_input(cycle, a, "srsp", flit)
        drive = {f"agent_{name}_i": value for name, value in values.items()}
        if self.in_reset:
            mem = self.memory.drive = self.memory.idle_drive()
        else:
            mem = self.memory.transmit(cycle)
        for name, pin in MEM_IN.items():
            drive[pin] = mem[name]
        self._apb_drive(cycle, drive)
        return drive

    def _record_input(self, cycle, a, channel, what):
        self.flit_log.append((cycle, a, channel, what))

        def feed():
            if self.model_down[a] is not None and self.model_down[a] <= cycle:
                return
            if channel == "req":
                self.model.req(cycle, a, decode(what)[0])
            elif channel == "srsp":
                self.model.srsp(cycle, a, decode(what)[0])
            else:
                hdr, data, dpar = what
                (txn, beat, err), _ = decode_dat_hdr(hdr)
                self.model.dati(cycle, a, txn, beat, err, data, not bad_parity_bytes(data, dpar, HALF_BYTES))

        self.pending_inputs.append(feed)

    # MEASUREMENTS
    def flits(self, channel, agent=None, op=None, line=None, since=0):
        found = []
        for cycle, a, seen, what in self.flit_log:
            if seen != channel or cycle < since or (agent is not None and a != agent):
                continue
            if channel in ("snp", "rsp", "req", "srsp"):
                if channel in ("req", "srsp"):
                    what = decode(what)[0]
                if (op is not None and what.op != op) or (line is not None and what.line != line):
                    continue
            found.append((cycle, a, what))
        return found

    def snoops_of(self, line, since=0):
        return [(cycle, a) for cycle, a, msg in self.flits("snp", op=OP_SNP_INV, line=line, since=since)]

    @staticmethod
    def describe_flit(what):
        return describe(what) if hasattr(what, "op") else str(what)
