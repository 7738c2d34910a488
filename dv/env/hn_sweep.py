from cocotb.triggers import ClockCycles, Lock, RisingEdge

from dv.env.hn_ext import FAULT_LIMIT, ExtCore, ExtEnv
from dv.env.hn_scenarios import own_line
from dv.model.hn_flit import (
    FLIT_BYTES,
    FULL_MASK,
    LINE_BYTES,
    OP_GET_OWN,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_SNP_RSP,
    Msg,
    bad_parity_bytes,
)

LINK_LIMIT = 12000  # cycles for a contained link to come back through the handshake
LINK_SLEEP = 960  # cycles of every link-down before its acknowledge can rise again
ACT_LIMIT = 600  # cycles for the traffic to carry an armed flip
SETTLE = 3  # cycles past the bound in which a late or second event still counts against the flip
IDLE_LIMIT = 4000
FOLLOW_LIMIT = 200  # cycles to wait for the later transfer that may report the same flip again
CREDIT_PAST_POOL = "home returned more"
FLIT_PIN_BITS = 288  # flit and its parity
DAT_HEADER_BITS = range(288, 306)
DAT_DATA_BITS = range(0, 288)


def rotating(bits, turn, spread=8):
    """One bit in every spread, its position moving by one with each byte and with turn."""
    return [bit for bit in bits if bit % spread == (bit // 8 + turn) % spread]


def spread_over(bits, agents):
    """Each bit on exactly one agent, the agent moving with the bit and with the byte."""
    share = {a: [] for a in agents}
    for bit in bits:
        share[agents[(bit + bit // 8) % len(agents)]].append(bit)
    return share


def interleave(*lists):
    merged = []
    for number in range(max((len(items) for items in lists), default=0)):
        merged += [items[number] for items in lists if number < len(items)]
    return merged


def check_sweep(dut, env, sweep, links=True):
    for error in env.core.credit_errors:
        cycle, agent = int(error.split(":")[0].split()[1]), int(error.split(":")[1].split()[1])
        flip = next((name for started, name in reversed(sweep.history) if started <= cycle and
                     name.endswith(f"agent {agent}")), None)
        sweep.failures.append(f"{error}, during or after the flip {flip}")
    stray = sweep.resolve()
    if stray:
        sweep.failures.append(f"{len(stray)} fault events that no flip explains (cycle, code): {stray[:8]}")
    for agent, expected in enumerate(sweep.expected_downs):
        lost = len(env.core.downs[agent])
        if links and lost != expected:
            sweep.failures.append(f"agent {agent} lost its link {lost} times for {expected} contained flips")
    dut._log.info("swept: %s", sweep.summary())
    if sweep.followers:
        dut._log.info("flips also reported, within the bound, at a later transfer of the same data: %s",
                      sweep.followers)
    if sweep.indices:
        dut._log.info("FAULT_FIRST indices seen where none is predicted: %s",
                      {channel: sorted(seen) for channel, seen in sweep.indices.items()})
    assert not sweep.failures, f"{len(sweep.failures)} sweep failures:\n" + "\n".join(sweep.failures[:40])


# JOBS, EACH A COROUTINE FUNCTION OF (SWEEP, AGENT)
def pin_job(channel, bit, code, down, label):
    async def job(sweep, agent):
        prepare, fire = sweep.stimulus(channel, agent)
        await prepare()
        await sweep.flip(label, agent, bit, code, agent, sweep.pin(channel, bit, agent), fire, down=down, fatal=down)

    return job


def point_job(point, channel, bit, code, down, label):
    async def job(sweep, agent):
        prepare, fire = sweep.stimulus(channel, agent)
        await prepare()
        await sweep.flip(label, agent, bit, code, agent, sweep.inject(point, bit, agent, channel), fire, down=down,
                         fatal=down)

    return job


def dato_data_job(point, bit):
    """A flip of DAT out data or data parity leaves unchecked and reaches the agent as bad parity."""
    async def job(sweep, agent):
        port = sweep.env.ports[agent]
        port.bad_dpar_allowed += 1
        _, fire = sweep.stimulus("dato", agent)

        async def reached(cycle):
            if port.bad_dpar_allowed:
                sweep.fail(f"DAT out data point bit {bit} agent {agent}: the beat reached the agent with good parity")
                port.bad_dpar_allowed = 0

        await sweep.flip("DAT out data point", agent, bit, None, None, sweep.inject(point, bit, agent, "dato"), fire,
                         after=reached)

    return job


async def until(env, condition, limit):
    """Polls once per cycle; the end-of-cycle checks run once per cycle however many wait."""
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.clk)
        if env.core.checked != env.cycle:
            env.core.checked = env.cycle
            env.check()
    return condition()


class SweepCore(ExtCore):
    """ExtCore whose agents drop a flit or beat that arrives with a bad header, as the bridge does.

    It also logs every outbound transfer and the ID of every R handshake.
    """

    def __init__(self, *args, **options):
        self.checked = None  # cycle of the last end-of-cycle check from a sweep's wait
        self.credit_errors = []  # credit pulses past an agent's pool, kept for the sweep's failures
        self.outbound = []  # (cycle, agent, channel)
        self.dropped = []  # (cycle, agent, channel) of outbound flits dropped by their agent
        self.r_beats = []  # (cycle, arid) of each R handshake
        self.w_beats = []  # cycle of each W handshake
        super().__init__(*args, **options)
        memory_w = self.memory._w

        def on_w(now, pins):
            self.w_beats.append(now)
            memory_w(now, pins)

        self.memory._w = on_w
        memory_r = self.memory.on_r

        def on_r(now, arid, *rest):
            self.r_beats.append((now, arid))
            memory_r(now, arid, *rest)

        self.memory.on_r = on_r

    def all_errors(self):
        for port in self.ports:
            if any(CREDIT_PAST_POOL in error for error in port.errors):
                self.credit_errors += [error for error in port.errors if CREDIT_PAST_POOL in error]
                port.errors[:] = [error for error in port.errors if CREDIT_PAST_POOL not in error]
        return super().all_errors()

    def _agent_pins(self, now, pins, a):
        got = super()._agent_pins(now, pins, a)
        for channel, payload, parity, width in (("snp", "flit", "par", FLIT_BYTES), ("rsp", "flit", "par", FLIT_BYTES),
                                                 ("dato", "hdr", "hpar", 2)):
            if not got[f"{channel}_valid"]:
                continue
            self.outbound.append((now, a, channel))
            value, check = got[f"{channel}_{payload}"], got[f"{channel}_{parity}"]
            if value is not None and check is not None and bad_parity_bytes(value, check, width):
                got[f"{channel}_valid"] = 0
                self.dropped.append((now, a, channel))
        return got


class SweepEnv(ExtEnv):
    def __init__(self, dut, seed=1, model=True, **options):
        super().__init__(dut, seed=seed, model=model, **options)
        self.core = SweepCore(seed=seed, model=model, **options)


class Cursor:
    """Cycle of the nth entry of a growing log, from its length now on, that matches."""

    def __init__(self, log, match, nth=1):
        self.log = log
        self.position = len(log)
        self.match = match
        self.left = nth
        self.found = None

    def __call__(self):
        while self.found is None and self.position < len(self.log):
            entry = self.log[self.position]
            self.position += 1
            if self.match(entry):
                self.left -= 1
                if not self.left:
                    self.found = entry[0]
        return self.found


class Handshake:
    """Cycle of the first R or B handshake from now on."""

    def __init__(self, log, nth=1):
        self.log = log
        self.position = len(log) + nth - 1

    def __call__(self):
        return self.log[self.position] if self.position < len(self.log) else None


class Lines:
    def __init__(self, base):
        self.next = base

    def take(self):
        line = self.next
        self.next += LINE_BYTES * 3
        return line


class Sweep:
    """Single flips, one at a time in the fault log, while links come back on their own.

    A flip holds the lock from its arm until the fault log is read and cleared, so every fault event
    and FAULT_FIRST belong to exactly one flip. Each agent's link return runs outside the lock.
    """

    def __init__(self, env, base):
        self.env = env
        self.lines = Lines(base)
        self.lock = Lock()
        self.failures = []
        self.misses = []  # (text, code, cycle) of flips with no event of their code in the window
        self.latency = {}  # channel -> latencies in cycles
        self.swept = {}  # channel -> flips
        self.claimed = set()
        self.indices = {}  # channel -> FAULT_FIRST indices seen where none is predicted
        self.expected_downs = [0] * len(env.ports)
        self.followers = {}  # channel -> second events raised by a later transfer of the same flipped data
        self.history = []  # (cycle, flip) as each flip starts, for the report of an error

    def fail(self, text):
        self.failures.append(text)
        self.env.log.warning("sweep: %s", text)

    # ONE FLIP
    async def flip(self, channel, agent, bit, code, index, arm, fire, down=False, fatal=None, after=None,
                   probe=False, follower=None):
        """arm() returns a function giving the cycle of the transfer that carries the flip, None before it.

        code None means that the home reports nothing. index is a value, a function of that cycle, or
        None where the specification leaves it open. after() runs under the lock once the log is read.
        A probe that sees no event at all returns None instead of failing. Returns the cycle otherwise.
        follower(cycle) gives the cycle of a later transfer that the flip leaves without its context (the
        other beat of a dropped R beat, or the write buffer row that a flipped DAT in buffer row becomes),
        which may raise one more event of code within the bound.
        """
        env = self.env
        name = f"{channel} bit {bit}" + ("" if agent is None else f" agent {agent}")
        self.history.append((env.cycle, name))
        async with self.lock:
            mark = len(env.faults.events)
            downs = None if agent is None else len(env.core.downs[agent])
            ups = None if agent is None else len(env.core.ups[agent])
            carried = await arm()
            await fire()
            if not await until(env, lambda: carried() is not None, ACT_LIMIT):
                self.fail(f"{name}: no transfer carried the flip within {ACT_LIMIT} cycles")
                env.core.flips[:] = [flip for flip in env.core.flips if flip["cycle"] is not None]
                return None
            cycle = carried()
            await until(env, lambda: env.cycle > cycle + FAULT_LIMIT + SETTLE, FAULT_LIMIT + SETTLE + 4)
            follows = None
            if follower is not None:
                await until(env, lambda: follower(cycle) is not None, FOLLOW_LIMIT)
                follows = follower(cycle)
            if follows is not None:
                await until(env, lambda: env.cycle > follows + FAULT_LIMIT + SETTLE, follows + FAULT_LIMIT + SETTLE + 4)
            if probe and len(env.faults.events) == mark:
                await env.clear_faults()
                return None
            self.swept[channel] = self.swept.get(channel, 0) + 1
            await self._judge(name, channel, code, index, cycle, mark, fatal, follows)
            if after is not None:
                await after(cycle)
        if agent is not None:
            if down:
                self.expected_downs[agent] += 1
                await self.link_back(name, agent, ups)
            elif len(env.core.downs[agent]) != downs:
                self.fail(f"{name}: the link went down for a fault that is only logged")
        return cycle

    async def _judge(self, name, channel, code, index, cycle, mark, fatal, follows=None):
        env = self.env
        found = [(number, seen_cycle, seen) for number, (seen_cycle, seen) in enumerate(env.faults.events[mark:], mark)]
        self.claimed.update(number for number, _, _ in found)
        fatal_level = env.faults.level("fault_fatal_o")
        first = await env.reg("FAULT_FIRST")
        if code is None:
            if found or first:
                self.fail(f"{name}: the home reports nothing for it, seen codes "
                          f"{[(seen, at - cycle) for _, at, seen in found]} and FAULT_FIRST {first:#x}")
                await env.clear_faults()
            return
        hits = [at for _, at, seen in found if seen == code]
        others = [(seen, at - cycle) for _, at, seen in found if seen != code]
        if not hits:
            self.misses.append((f"{name}: expected code {code} within {FAULT_LIMIT} cycles of the transfer at cycle "
                                f"{cycle}" + (f", seen (code, cycles) {others}" if others else ""), code, cycle))
        else:
            latency = hits[0] - cycle
            self.latency.setdefault(channel, []).append(latency)
            if not 0 <= latency <= FAULT_LIMIT:
                self.fail(f"{name}: code {code} reported {latency} cycles after the transfer")
            if follows is not None and len(hits) == 2 and hits[1] - follows <= FAULT_LIMIT:
                self.followers[channel] = self.followers.get(channel, 0) + 1
                hits = hits[:1]
            if len(hits) > 1 or others:
                self.fail(f"{name}: {len(hits)} events of code {code} and others {others} (code, cycles) for one flip")
        if fatal is not None and fatal_level != int(fatal):
            self.fail(f"{name}: fault_fatal_o is {fatal_level} after code {code}, {int(fatal)} expected")
        if callable(index):
            index = index(cycle)
        if not first >> 31 or first & 0x1F != code or first >> 30 & 1:
            self.fail(f"{name}: FAULT_FIRST {first:#010x}, code {code} expected")
        elif index is None:
            self.indices.setdefault(channel, set()).add(first >> 8 & 0xFF)
        elif first >> 8 & 0xFF != index:
            self.fail(f"{name}: FAULT_FIRST index {first >> 8 & 0xFF}, expected {index} (code {code})")
        await env.clear_faults()

    async def link_back(self, name, agent, ups):
        env = self.env
        # Sleep through most of the link-down walk, which cannot end sooner.
        await ClockCycles(env.clk, LINK_SLEEP)
        if not await until(env, lambda: len(env.core.ups[agent]) > ups and env.ports[agent].up, LINK_LIMIT):
            self.fail(f"{name}: agent {agent}'s link not back within {LINK_LIMIT} cycles")
            raise AssertionError(f"agent {agent}'s link did not come back after {name}")

    async def ready(self, agent):
        """The agent's link is up, it has its credits and nothing of its own is in flight."""
        env = self.env
        port = env.ports[agent]
        if not await until(env, lambda: port.up and port.held["acq"] and port.held["rel"] and port.held["srsp"] and
                           port.held["dati"] >= 2 and env.agents[agent].idle(), IDLE_LIMIT):
            raise AssertionError(f"agent {agent} not up and idle within {IDLE_LIMIT} cycles")

    # ARMS
    def pin(self, channel, bit, agent=0):
        core = self.env.core

        async def arm():
            flip = core.flip_pin(channel, bit, agent=agent)
            self._prune()
            return lambda: flip["cycle"]

        return arm

    def pin_memory(self, channel, bit):
        """A flip of an R or B beat, carried by the handshake of the flipped beat."""
        core = self.env.core
        kind = "r" if channel == "mem_r" else "b"

        async def arm():
            flip = core.flip_pin(channel, bit)
            self._prune()

            def carried():
                if flip["cycle"] is None:
                    return None
                return next((at for at in core.handshakes[kind] if at >= flip["cycle"]), None)

            return carried

        return arm

    def inject(self, point, bit, agent, channel):
        """An INJ_CTRL arm, carried by the first transfer of channel (of agent where it has one) after it."""
        env = self.env

        async def arm():
            await env.arm(point, bit, agent)
            await env.cycles(3)
            if channel in ("req", "dati", "srsp"):
                return Cursor(env.core.flit_log, lambda entry: entry[1] == agent and entry[2] == channel)
            if channel in ("snp", "rsp", "dato"):
                return Cursor(env.core.outbound, lambda entry: entry[1] == agent and entry[2] == channel)
            if channel in ("r", "b"):
                return Handshake(env.core.handshakes[channel])
            raise ValueError(channel)

        return arm

    def _prune(self):
        flips = self.env.core.flips
        flips[:] = [flip for flip in flips if flip["cycle"] is None or flip.get("key") is not None]

    # TRAFFIC
    def trigger(self, line, agent):
        """Another agent whose link is up asks for ownership of line, which snoops agent."""
        env = self.env
        for other in (1, 2, 3, 0):
            if other == agent or not env.ports[other].up:
                continue
            if other == 0:
                env.bridge.write(line, bytes([0x3C]) * LINE_BYTES, FULL_MASK, domain=1, ordered=False)
                return True
            if env.cpu(other).request(OP_GET_OWN, line, new_data=bytes([other]) * LINE_BYTES):
                return True
        return False

    async def shared_copy(self, agent):
        env = self.env
        line = self.lines.take()
        cpu = env.cpu(agent)
        assert cpu.request(OP_RD_SHARED, line)
        if not await until(env, lambda: line in cpu.cache, IDLE_LIMIT):
            raise AssertionError(f"agent {agent} got no shared copy of {line:#x}")
        return line

    async def owned_copy(self, agent):
        env = self.env
        line = self.lines.take()
        if agent != 0:
            cpu = env.cpu(agent)
            await own_line(env, cpu, line)
            cpu.cache[line][2] = True
        return line

    def read(self, agent, op=OP_RD_ONCE):
        env = self.env
        line = self.lines.take()
        if agent == 0:
            assert env.bridge.read_once(line) is not None
        else:
            assert env.cpu(agent).request(op, line)
        return line

    def write_line(self, agent, line):
        env = self.env
        if agent == 0:
            env.bridge.write(line, bytes([0x5A]) * LINE_BYTES, FULL_MASK, domain=2, ordered=False)
        else:
            env.cpu(agent).write_back(line)

    async def wait_trigger(self, line, agent):
        if not await until(self.env, lambda: self.trigger(line, agent), IDLE_LIMIT):
            raise AssertionError(f"no agent up to snoop agent {agent}")

    async def stray_srsp(self, agent):
        """A snoop response on the bridge, which holds no lines; only its bad parity may be reported."""
        env = self.env
        env.core.bypass.append((agent, "srsp"))
        env.ports[agent].send_srsp(Msg(OP_SNP_RSP, txn=0x41, addr=self.lines.take(), pending=False))

    def stimulus(self, channel, agent):
        """(prepare, fire) coroutine functions that make agent carry a transfer on channel."""
        noop = _nothing
        held = {}
        if channel == "req":
            async def fire():
                self.read(agent)
            return noop, fire
        if channel in ("srsp", "snp"):
            if agent == 0 and channel == "srsp":
                async def fire():
                    await self.stray_srsp(agent)
                return noop, fire

            async def prepare():
                held["line"] = await self.shared_copy(agent)

            async def fire():
                await self.wait_trigger(held["line"], agent)
            return prepare, fire
        if channel == "dati":
            async def prepare():
                held["line"] = await self.owned_copy(agent)

            async def fire():
                self.write_line(agent, held["line"])
            return prepare, fire
        if channel == "rsp":
            async def fire():
                line = self.lines.take()
                if agent == 0:
                    self.env.bridge.write(line, bytes([0x77]) * LINE_BYTES, FULL_MASK, domain=3, ordered=False)
                else:
                    assert self.env.cpu(agent).request(OP_GET_OWN, line, new_data=bytes(LINE_BYTES))
            return noop, fire
        if channel == "dato":
            async def fire():
                self.read(agent)
            return noop, fire
        raise ValueError(channel)

    # WORKERS
    async def worker(self, agent, jobs):
        """Runs one agent's flips in order; each job is a coroutine function of (sweep, agent)."""
        try:
            for job in jobs:
                await self.ready(agent)
                await job(self, agent)
        except AssertionError:
            self.env.log.warning("last flips (cycle, flip): %s", self.history[-12:])
            raise

    def resolve(self):
        """Failures for flips without an event of their code, with the event that came later if any."""
        events = self.env.faults.events
        for text, code, cycle in self.misses:
            later = next((at for at, seen in events if seen == code and at >= cycle), None)
            self.failures.append(text + (f"; code {code} came {later - cycle} cycles after the transfer"
                                         if later is not None else f"; code {code} never came"))
        self.misses = []
        stray = [(at, seen) for number, (at, seen) in enumerate(events) if number not in self.claimed]
        return stray

    def summary(self):
        parts = []
        for channel in sorted(self.swept):
            seen = self.latency.get(channel)
            span = f"{min(seen)} to {max(seen)} cycles" if seen else "no event timed"
            parts.append(f"{channel}: {self.swept[channel]} flips, {span}")
        return "; ".join(parts)


async def _nothing():
    return None
