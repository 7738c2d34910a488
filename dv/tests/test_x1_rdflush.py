import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_RD_DATA, OP_RD_ONCE

LIMIT_US = 600
FLUSH_LIMIT_CYCLES = 4000
TRACKERS = 48
LINE = 0x40
HOLD_CYCLES = 900  # under the flush limit, so no read is ended by force


# HELPERS
class SafeWatch:
    """First cycles of the controller's flush and safe-state flags, sampled at every clock edge."""

    def __init__(self, env):
        self.env = env
        self.core = env.dut.u_dut.u_core
        self.flush_cycle = None
        self.safe_cycle = None
        self.task = cocotb.start_soon(self._run())

    def clear(self):
        self.flush_cycle = None
        self.safe_cycle = None

    async def _run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            now = self.env.fabric.now()
            if self.flush_cycle is None and int(self.core.flush.value):
                self.flush_cycle = now
            if self.safe_cycle is None and int(self.core.safe.value):
                self.safe_cycle = now


async def reach_safe(env, start):
    while True:
        state = await env.reg_read(bm.REG_STATE)
        if state & 3 == bm.STATE_SAFE:
            env.model.enter_safe()
            return env.fabric.now() - start
        if env.fabric.now() - start > FLUSH_LIMIT_CYCLES:
            env.error(f"STATE {state:#x} is not SAFE {FLUSH_LIMIT_CYCLES} cycles after the flush")
            return None


def read_onces_after(flits, cycle):
    return [(seen, what) for seen, what in flits.messages("req", OP_RD_ONCE) if seen >= cycle]


def check_quiet_in_safe(env, flits, watch, what):
    if watch.safe_cycle is None:
        env.error(f"{what}: the safe-state flag never rose")
        return
    late = read_onces_after(flits, watch.safe_cycle)
    if late:
        first, flit = late[0]
        env.error(f"{what}: {len(late)} read-onces left in the safe state, the first at cycle {first} "
                  f"for line {flit.line:#x}, {first - watch.safe_cycle} cycles after the flag rose")


def check_whole(env, handles, what):
    for handle in handles:
        if len(handle.rresp) != handle.expect.length:
            env.error(f"{what}: {handle.expect.describe()} got {len(handle.rresp)} of "
                      f"{handle.expect.length} beats")


# LONG BURSTS QUEUED BEHIND BUSY TRACKERS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_long_bursts_behind_busy_trackers(dut):
    """Every read tracker waits for held data while 16-line bursts of six IDs wait for trackers."""
    env = X1Env(dut, seed=501, backpressure=0, gaps=0, home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    watch = SafeWatch(env)

    short = []
    for number in range(TRACKERS):
        line = 0x50_0000 + LINE * number
        env.home.delay_next(OP_RD_DATA, line, HOLD_CYCLES)
        short.append(env.read(arid=number, addr=line, length=2))
    await env.fabric.wait_for(lambda: len(flits.messages("req", OP_RD_ONCE)) >= TRACKERS, 1000,
                              "every read tracker busy")

    # Two 16-line bursts on each of six IDs, of full and narrow beats
    long = []
    for number in range(12):
        arid = TRACKERS + number % 6
        base = 0x51_0000 + 0x1000 * number
        if number % 3 == 2:
            long.append(env.read(arid=arid, addr=base, length=256, size=2))
        else:
            long.append(env.read(arid=arid, addr=base + 0x20, length=32))
    # The front end takes only a few bursts while its piece generator waits, so the flush comes
    # with pieces of taken bursts still to be generated and the rest of the ARs still queued.
    await env.fabric.wait_for(lambda: sum(h.ar_cycle is not None for h in long) >= 4, 2000,
                              "four long bursts accepted")
    await ClockCycles(dut.clk, 20)
    accepted = sum(h.ar_cycle is not None for h in long)
    sent = len(flits.messages("req", OP_RD_ONCE))

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    took = await reach_safe(env, start)
    await env.wait_all(timeout_cycles=8000)
    check_quiet_in_safe(env, flits, watch, "long bursts")
    # Every tracker was busy when the flush began, so no piece took one before it
    during = read_onces_after(flits, watch.flush_cycle or 0)
    if during:
        env.error(f"long bursts: {len(during)} read-onces left during the flush, the first at cycle "
                  f"{during[0][0]}")
    check_whole(env, short + long, "long bursts")
    okay = sum(resp == bm.OKAY for handle in long for resp in handle.rresp)
    dut._log.info("%d of 12 bursts of 16 lines taken behind %d read-onces: flush at %s, safe "
                  "at %s (%s cycles), %d read-onces before the flush and %d after, %d of %d beats "
                  "of the long bursts OKAY", accepted, TRACKERS,
                  watch.flush_cycle, watch.safe_cycle, took, sent,
                  len(flits.messages("req", OP_RD_ONCE)) - sent, okay,
                  sum(handle.expect.length for handle in long))
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()


# A BURST TAKEN AS THE FLUSH STARTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def burst_taken_as_the_flush_starts(dut):
    """A 16-line AR presented a swept number of cycles after CMD.flush, with the engines idle."""
    env = X1Env(dut, seed=502, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    watch = SafeWatch(env)
    swept = []

    for delay in range(16):
        watch.clear()
        handles = []

        async def late_read():
            await ClockCycles(dut.clk, delay)
            handles.append(env.read(arid=delay, addr=0x60_0000 + 0x1000 * delay, length=32))

        reader = cocotb.start_soon(late_read())
        start = env.fabric.now()
        await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
        # The model stays in RUN until the AR is queued, so a burst the bridge still takes is
        # expected with its data, and relaxed to SLVERR below.
        await reader
        env.model.enter_flush()
        env.relax_outstanding()
        await reach_safe(env, start)
        await env.wait_all(timeout_cycles=4000)
        what = f"AR {delay} cycles after CMD.flush"
        check_quiet_in_safe(env, flits, watch, what)
        check_whole(env, handles, what)
        handle = handles[0]
        offset = handle.ar_cycle - watch.flush_cycle
        swept.append((delay, offset, sum(resp == bm.OKAY for resp in handle.rresp)))
        await env.resume()

    dut._log.info("AR sweep (delay, AR handshake from the flush flag, OKAY beats): %s", swept)
    if not any(offset < 0 for _, offset, _ in swept):
        env.error("no AR of the sweep was taken before the flush started")
    env.read(arid=1, addr=0x60_0000, length=2)
    await env.wait_all()
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()


# PIECES WAITING WHILE THE MASTER HOLDS RREADY LOW
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_rready_held_low(dut):
    """Every read tracker holds returned data behind a low RREADY while 16-line bursts wait."""
    env = X1Env(dut, seed=503, backpressure=0, gaps=0, home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    watch = SafeWatch(env)
    env.r_sink.clear_pause_generator()
    env.r_sink.pause = True

    handles = []
    for number in range(TRACKERS):
        handles.append(env.read(arid=number, addr=0x70_0000 + LINE * number, length=2))
    for number in range(4):
        handles.append(env.read(arid=TRACKERS + number, addr=0x71_0000 + 0x1000 * number, length=32))
    await env.fabric.wait_for(
        lambda: sum(1 for _, channel, _ in flits.flits if channel == "dati") >= 2 * TRACKERS, 2000,
        "data of every read tracker returned")
    await ClockCycles(dut.clk, 20)

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    took = await reach_safe(env, start)
    dut._log.info("flush with RREADY low and every read tracker holding data: safe state after %s "
                  "cycles (limit %d)", took, FLUSH_LIMIT_CYCLES)
    env.r_sink.pause = False
    await env.wait_all(timeout_cycles=8000)
    check_quiet_in_safe(env, flits, watch, "RREADY low")
    check_whole(env, handles, "RREADY low")
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()
