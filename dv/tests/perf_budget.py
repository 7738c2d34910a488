from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_WR_LINE, RELEASE_OPS

WINDOW_SKIP = 200  # lines left out at the start of the sustained window
WINDOW_MIN = 1000
POOL_SIZES = {"acq": 32, "rel": 32, "dato": 64}

# The home model counts its round trip and credit loop from the cycle it samples a flit to the
# cycle it drives the answer, one cycle short of the pins. In a full-line stream nearly every grant
# also waits a cycle behind a write-ack on RSP, so the round trip at the pins peaks at the setting
# plus two.
ROUND_TRIP_SEEN = 2
CREDIT_LOOP_SEEN = 1
CREDIT_LOOP = 61  # at the pins, in the runs at the round-trip bound and at the least credits
LEAST_CREDIT_FLOOR = 0.88  # the specification's rate at the least credits


def least_credits(loop):
    """Home options granting the specification's least credits for 0.45 lines per cycle at a
    credit loop at the pins of loop cycles."""
    per_class = -(-45 * (loop + 3) // 100)
    return {"req_credits": per_class, "rel_credits": per_class,
            "dato_credits": -(-90 * (loop + 3) // 100)}


def rates(done_cycles, skip=WINDOW_SKIP, line_bytes=64, bytes_per_cycle=32):
    """Sustained and first-to-last rate from the cycle each line's last W beat was taken."""
    window = sorted(done_cycles)[skip - 1:]
    if len(window) - 1 < WINDOW_MIN:
        raise ValueError(f"{len(window) - 1} lines after the first {skip}, need {WINDOW_MIN}")
    sustained = (len(window) - 1) * line_bytes / (window[-1] - window[0]) / bytes_per_cycle
    return sustained, len(window) - 1, window[-1] - window[0]


def start_budget(dut, env):
    budget = Budget(dut, dut.u_dut.u_core.u_wr, env.fabric.now,
                    {pool: env.home.grants[pool] for pool in POOL_SIZES})
    cocotb.start_soon(budget.run())
    return budget


def check_pins(env, budget, start_cycle, round_trip, credit_loop):
    """Fails the test unless the home's round trip peaks at round_trip and every credit comes back
    credit_loop cycles after its flit, both at the pins."""
    trips = budget.round_trips(start_cycle)
    if not trips:
        env.error(f"no home round trip seen after cycle {start_cycle}")
        return
    env.log.info("home round trip at the pins mean %.1f, min %d, max %d, set for %d",
                 sum(trips) / len(trips), min(trips), max(trips), round_trip)
    if max(trips) != round_trip:
        env.error(f"home round trip at the pins peaks at {max(trips)} cycles, set for {round_trip}")
    for pool in budget.pools:
        loops = budget.credit_loops(pool)
        if not loops or {min(loops), max(loops)} != {credit_loop}:
            seen = f"{min(loops)} to {max(loops)}" if loops else "none"
            env.error(f"{pool} credit loop at the pins {seen} cycles, set for {credit_loop}")


def _field(value, shift, bits):
    return (value >> shift) & ((1 << bits) - 1)


class Budget:
    """Where the time of each written line goes, from engine signals and the fabric pins.

    Every value is sampled at the rising edge, so it is the value of the cycle that just ended.
    Stages of a tracker: allocation, get-ownership at the pins, grant at the pins, commit pick,
    commit decision (the tracker is free in the next cycle).
    """

    def __init__(self, dut, engine, clock, pools=None):
        self.dut = dut
        self.pools = dict(POOL_SIZES if pools is None else pools)  # credits granted at link-up
        self.engine = engine
        self.clock = clock  # cycle number of the environment
        self.alloc = {}
        self.getown = {}
        self.grant = {}
        self.pick = {}
        self.lines = []  # (alloc, getown, grant, pick, done, write-line, last beat)
        self.decided = deque()
        self.sent = deque()
        self.pulses = {pool: deque() for pool in self.pools}
        self.flits = {pool: deque() for pool in self.pools}
        self.held = dict.fromkeys(self.pools, 0)
        self.granted = dict.fromkeys(self.pools, 0)
        self.held_log = []  # (cycle, credits held at the bridge per pool)
        self.loop = {pool: [] for pool in self.pools}  # flit at the pins to its credit back
        self.share = {pool: [] for pool in self.pools}  # credit at the pins to the flit spending it

    @staticmethod
    def _int(handle):
        try:
            return int(handle.value)
        except ValueError:
            return 0

    async def run(self):
        dut, engine = self.dut, self.engine
        while True:
            await RisingEdge(dut.clk)
            now = self.clock()
            if self._int(engine.alloc_valid):
                self.alloc[self._int(engine.alloc_idx)] = now
            if self._int(engine.pick_valid):
                self.pick[self._int(engine.pick_idx)] = now
            if self._int(engine.done_valid) and self._int(engine.done_end):
                trk = self._int(engine.done_idx)
                if trk in self.alloc and trk in self.grant:
                    self.decided.append((self.alloc.pop(trk), self.getown.pop(trk, None),
                                         self.grant.pop(trk), self.pick.pop(trk, None), now))
            if self._int(dut.fab_rsp_valid_i):
                flit = self._int(dut.fab_rsp_flit_i)
                if _field(flit, 0, 4) == OP_GRANT:
                    self.grant[_field(flit, 8, 8)] = now
            crd = self._int(dut.fab_req_crd_i)
            self._pulse("acq", crd & 1, now)
            self._pulse("rel", (crd >> 1) & 1, now)
            self._pulse("dato", self._int(dut.fab_dato_crd_i), now)
            if self._int(dut.fab_req_valid_o):
                flit = self._int(dut.fab_req_flit_o)
                op = _field(flit, 0, 4)
                if op == OP_GET_OWN:
                    self.getown[_field(flit, 8, 8)] = now
                    self._flit("acq", now)
                elif op == OP_WR_LINE:
                    self._flit("rel", now)
                    if self.decided:
                        self.sent.append(self.decided.popleft() + (now,))
                else:
                    self._flit("rel" if op in RELEASE_OPS else "acq", now)
            if self._int(dut.fab_dato_valid_o):
                self._flit("dato", now)
                if (self._int(dut.fab_dato_hdr_o) >> 8) & 1 and self.sent:
                    self.lines.append(self.sent.popleft() + (now,))
            self.held_log.append((now, tuple(self.held[pool] for pool in self.pools)))

    def _pulse(self, pool, pulse, now):
        if not pulse:
            return
        self.held[pool] += 1
        self.pulses[pool].append(now)
        # The pool's first pulses are its grant at link-up, and the rest return a sent flit.
        if self.granted[pool] < self.pools[pool]:
            self.granted[pool] += 1
        elif self.flits[pool]:
            self.loop[pool].append(now - self.flits[pool].popleft())

    def _flit(self, pool, now):
        self.held[pool] -= 1
        self.flits[pool].append(now)
        if self.pulses[pool]:
            self.share[pool].append(now - self.pulses[pool].popleft())

    def window(self, start_cycle):
        """Lines allocated from start_cycle with every stage seen."""
        return [entry for entry in self.lines if entry[0] >= start_cycle and None not in entry]

    def round_trips(self, start_cycle):
        """Get-ownership to grant at the pins of each line allocated from start_cycle."""
        return [entry[2] - entry[1] for entry in self.window(start_cycle)]

    def credit_loops(self, pool):
        """Flit to its credit at the pins, without the first WINDOW_SKIP flits of the pool."""
        return self.loop[pool][WINDOW_SKIP:]

    def report(self, log, start_cycle):
        lines = self.window(start_cycle)
        if not lines:
            log.error("budget: no complete line after cycle %d", start_cycle)
            return

        def mean(values):
            return sum(values) / len(values) if values else float("nan")

        stages = (
            ("allocation to get-ownership at the pins", 0, 1),
            ("get-ownership to grant at the pins", 1, 2),
            ("grant at the pins to commit pick", 2, 3),
            ("commit pick to decision", 3, 4),
            ("tracker lifetime (allocation to free)", 0, 4),
            ("decision to write-line at the pins", 4, 5),
            ("decision to last data beat at the pins", 4, 6),
        )
        log.info("budget over %d lines allocated from cycle %d:", len(lines), start_cycle)
        for name, first, last in stages:
            spans = [entry[last] - entry[first] + (1 if (first, last) == (0, 4) else 0)
                     for entry in lines]
            log.info("  %-42s mean %6.1f  min %4d  max %4d", name, mean(spans), min(spans),
                     max(spans))
        end = max(entry[6] for entry in lines)
        held_log = [held for cycle, held in self.held_log if start_cycle <= cycle <= end]
        for index, (pool, size) in enumerate(self.pools.items()):
            loop = self.loop[pool][WINDOW_SKIP:]
            share = self.share[pool][WINDOW_SKIP:]
            held = [entry[index] for entry in held_log]
            log.info("  pool %-4s of %2d: idle at the bridge mean %5.1f, none %4.1f%% of cycles, "
                     "flit to credit mean %5.1f min %3d, credit to flit mean %5.1f min %3d", pool,
                     size, mean(held), 100 * sum(1 for value in held if value <= 0) / len(held),
                     mean(loop), min(loop, default=0), mean(share), min(share, default=0))
