import random

from cocotb.triggers import ClockCycles, RisingEdge

from dv.env import env as x1
from dv.env import env_x4
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import ACQUIRE_OPS, OP_GET_OWN, OP_GRANT, OP_WR_LINE

SAFE_LIMIT_CYCLES = 4000
NEVER = 100000
# Once the limit is reached nothing but a parked tracker is left, so the flush completes within
# a few cycles; the margin covers the STATE polls.
FORCED_END_MARGIN = 64
FORCED_END_FAULTS = {19, 20, 21, 23}


# HELPERS
async def watched(env, condition, cycles, what):
    try:
        await env.fabric.wait_for(condition, cycles, what)
        return True
    except AssertionError as failure:
        env.error(str(failure))
        return False


async def start_flush(env, limit):
    """CMD.flush after FLUSH_LIMIT is set; returns the cycle of the command's access phase."""
    await env.reg_write(bm.REG_FLUSH_LIMIT, limit)
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    start = env.fabric.now() - 1
    env.model.enter_flush()
    env.relax_outstanding()
    return start


async def poll_safe(env, start, limit):
    """Cycles from start to SAFE in STATE, or None after limit cycles."""
    while env.fabric.now() - start <= limit:
        state = await env.reg_read(bm.REG_STATE)
        if state & 3 == bm.STATE_SAFE:
            env.model.enter_safe()
            return env.fabric.now() - start
    return None


def write_line_beats(flits):
    """Line, cycle and data beat cycles of every write-line; beats pair with write-lines by order."""
    lines = flits.messages("req", OP_WR_LINE)
    beats = [cycle for cycle, channel, _ in flits.flits if channel == "dato"]
    return [(msg.line, cycle, beats[2 * number:2 * number + 2]) for number, (cycle, msg) in enumerate(lines)]


class LinkWatch:
    """Cycles in which the link went down and came up, as the fabric agent saw them."""

    def __init__(self, env):
        self.downs = []
        self.ups = []
        env.fabric.link.on_flit.append(self._seen)

    def _seen(self, cycle, channel, what):
        if channel == "link":
            (self.ups if what else self.downs).append(cycle)

    def after_loss(self, flits, lines):
        """Acquire-class flits of lines sent on a link brought up after the first loss."""
        if not self.downs:
            return []
        ups = [cycle for cycle in self.ups if cycle > self.downs[0]]
        if not ups:
            return []
        return [(cycle, msg) for cycle, channel, msg in flits.flits
                if channel == "req" and cycle >= ups[0] and msg.op in ACQUIRE_OPS and msg.line in lines]


def link_lost(env, cycle):
    env.expect_fault(24, cycle)
    env.allowed_faults.update(FORCED_END_FAULTS)
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    env.model.enter_flush()
    env.relax_outstanding()


# TRAFFIC OF EITHER VARIANT
def four_port(env):
    return isinstance(env, env_x4.X4Env)


def line_write(env, awid, addr, port=0):
    """A full-line write; on the four-port variant on the given port."""
    if four_port(env):
        return env.write(awid=awid, addr=addr, length=4, size=4, port=port)
    return env.write(awid=awid, addr=addr, length=2)


def held_line_write(env, awid, addr, port=0):
    """A full-line write whose W beats wait for release_write()."""
    if four_port(env):
        handle = env.write(awid=awid, addr=addr, length=4, size=4, port=port)
        env_x4.hold_w_beats(env, handle, 0)
        return handle
    return env.write(awid=awid, addr=addr, length=2, w_hold_after=0)


def release_write(env, handle):
    if four_port(env):
        env_x4.release_w_beats(env, handle)
    else:
        env.release_w(handle)


def line_read(env, arid, addr, port=0):
    if four_port(env):
        return env.read(arid=arid, addr=addr, length=4, size=4, port=port)
    return env.read(arid=arid, addr=addr, length=2)


# A LINE WAITING BEHIND A PARKED TRACKER
async def waiting_line_scenario(env, limit, grant_delay):
    """Two domains write one line; the first get-ownership is not answered before the flush limit."""
    flits = FlitLog(env.fabric)
    line = 0x76_0000
    env.home.delay_next(OP_GRANT, line, grant_delay)
    first = line_write(env, 0, line)
    second = line_write(env, 1, line)
    await watched(env, lambda: flits.messages("req", OP_GET_OWN, line) and second.w_done_cycle is not None,
                  500, "the first get-ownership and the second line's W data")
    await ClockCycles(env.dut.clk, 20)
    asked_before = len(flits.messages("req", OP_GET_OWN, line))
    if asked_before != 1:
        env.error(f"{asked_before} get-ownerships of {line:#x} before the flush, one wanted")

    start = await start_flush(env, limit)
    for handle in (first, second):
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    took = await poll_safe(env, start, SAFE_LIMIT_CYCLES)
    env.log.info("flush limit %d, grant delayed %d: SAFE %s cycles after CMD.flush", limit, grant_delay, took)
    if took is None:
        # The bursts stay open while the flush does, so the end checks would only wait them out
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after CMD.flush (limit {limit})")
        raise AssertionError("\n  ".join(env.errors))
    if took > limit + FORCED_END_MARGIN:
        env.error(f"SAFE {took} cycles after CMD.flush, flush limit {limit}; the flush is complete "
                  f"once the first tracker is parked and the waiting line is dropped")
    env.allowed_faults.update(FORCED_END_FAULTS)
    env.checkers.strict_seq = False
    await env.wait_all(timeout_cycles=8000)
    await watched(env, lambda: env.fabric.link.counts["link_down"] >= 1 and env.fabric.link.up, 3000,
                  "the link cycled after the forced end")
    asked = len(flits.messages("req", OP_GET_OWN, line))
    if asked != 1:
        env.error(f"{asked} get-ownerships of {line:#x}, the waiting line must be dropped without one")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} shows no forced end")
    for handle in (first, second):
        if handle.bresp != bm.SLVERR:
            env.error(f"B {bm.RESP_NAMES.get(handle.bresp)} for {handle.expect.describe()}, SLVERR expected")
    await env.finish(check_status=False)


# A B AHEAD OF ITS WRITE-LINE AT A FORCED END
def credit_options(form, held=2):
    """Home options that leave the bridge held credits of the withheld pool (held lines' worth)."""
    return dict(req_credits=32, rel_credits=held) if form == "rel" else dict(dato_credits=2 * held)


async def b_order_scenario(env, form, limit, back):
    """24 one-line writes on eight domains; release or DAT out credits stop before CMD.flush and
    come back back cycles after the flush limit."""
    flits = FlitLog(env.fabric)
    link = env.fabric.link
    await watched(env, lambda: link.held[form] == env.home.grants[form], 200, f"the {form} credits")
    link.withhold.add(form)
    handles = []
    for number in range(24):
        handles.append(line_write(env, (number // 4) % 2 if four_port(env) else number % 8,
                                  0x58_4000 + 0x40 * number, port=number % 4))
    await watched(env, lambda: len(flits.messages("rsp", OP_GRANT)) >= 24, 1500, "24 grants")
    await ClockCycles(env.dut.clk, 10)

    start = await start_flush(env, limit)
    env.allowed_faults.update(FORCED_END_FAULTS)
    env.checkers.strict_seq = False
    await ClockCycles(env.dut.clk, max(0, start + limit + back - env.fabric.now()))
    link.withhold.discard(form)
    took = await poll_safe(env, start, SAFE_LIMIT_CYCLES)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after CMD.flush")
    await env.wait_all(timeout_cycles=8000)
    await ClockCycles(env.dut.clk, 50)

    paired = {line: (cycle, beats) for line, cycle, beats in write_line_beats(flits)}
    early = []
    for handle in handles:
        line = handle.expect.lines[0].line
        if line not in paired or handle.b_cycle is None:
            continue
        cycle, beats = paired[line]
        last = max([cycle] + beats)
        if len(beats) < 2 or last >= handle.b_cycle:
            early.append(f"{line:#x} ID {handle.expect.awid} B {bm.RESP_NAMES.get(handle.bresp)} at "
                         f"{handle.b_cycle}, write-line at {cycle}, data beats at {beats}")
    env.log.info("%s credits withheld, flush at %d, limit %d, credits back %d cycles later: SAFE after %s, "
                 "%d bursts answered before their write-line and data left", form, start, limit, back, took,
                 len(early))
    for text in early[:8]:
        env.error(f"B before its write-line and data beats left the bridge: {text}")
    await env.finish(check_status=False)


# A LONG LINK LOSS WITH RELEASES WAITING FOR CREDITS
async def long_loss_scenario(env, seed, hold=5000):
    """60 writes of random shapes and 40 reads over 8 KiB on four IDs; release credits stop, then
    the acknowledge falls and stays low for hold cycles."""
    watch = LinkWatch(env)
    rng = random.Random(seed)
    base = 0x5A_0000
    kinds = ["write"] * 60 + ["read"] * 40
    rng.shuffle(kinds)
    variant = env_x4 if four_port(env) else x1
    for kind in kinds:
        shape = variant.random_burst(rng, base, 8192)
        number = rng.randrange(4)
        if kind == "write":
            shape["strobes"] = variant.random_strobes(rng, shape["length"])
        if four_port(env):
            shape["port"] = rng.randrange(4)
        if kind == "write":
            env.write(awid=number, **shape)
        else:
            # The racy data check takes bursts that read each line once
            incr = shape["burst"] == bm.INCR
            env.read(arid=number, racy=incr, check_data=incr, **shape)
    link = env.fabric.link
    await env.fabric.wait_for(lambda: link.counts["req"] > 20, 3000, "traffic on REQ")
    link.withhold.add("rel")
    await ClockCycles(env.dut.clk, rng.randint(100, 300))

    drop = env.fabric.now()
    env.fabric.link_reset(hold=hold)
    await RisingEdge(env.dut.clk)
    link.withhold.discard("rel")
    link_lost(env, drop)
    took = await poll_safe(env, drop, SAFE_LIMIT_CYCLES)
    env.log.info("acknowledge low at %d for %d cycles: SAFE %s cycles later", drop, hold, took)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after the acknowledge fell, while it stays low")
    await env.wait_all(timeout_cycles=3 * hold)
    await env.fabric.link_up(timeout_cycles=2 * hold)
    await ClockCycles(env.dut.clk, 200)
    if took is None:
        took = await poll_safe(env, drop, 3 * hold)
        env.log.info("SAFE %s cycles after the acknowledge fell, link down %s and up %s", took,
                     watch.downs, watch.ups)
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the link came back")
    await env.finish(check_status=False)


# LINES AND READ PIECES THAT REACH THE ENGINES JUST AFTER THE LOSS
async def lines_after_loss_scenario(env, k):
    """W data of one to three one-line writes and a one-line read arrive at T; the acknowledge
    falls at T + k for 20 cycles."""
    flits = FlitLog(env.fabric)
    watch = LinkWatch(env)
    count = 1 + k % 3
    lines = [0x5B_8000 + 0x40 * number for number in range(count)]
    writes = [held_line_write(env, number, line) for number, line in enumerate(lines)]
    await env.fabric.wait_for(lambda: all(handle.aw_cycle is not None for handle in writes), 200, "the AWs")
    await ClockCycles(env.dut.clk, 10)

    start = env.fabric.now()
    for handle in writes:
        release_write(env, handle)
    read_address = 0x5B_9000
    read = line_read(env, 9, read_address)
    await ClockCycles(env.dut.clk, k)
    drop = env.fabric.now()
    env.fabric.link_reset(hold=20)
    link_lost(env, drop)
    for handle in writes:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    read.allowed_resp = {bm.SLVERR}
    took = await poll_safe(env, drop, SAFE_LIMIT_CYCLES)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after the acknowledge fell")
    await env.wait_all(timeout_cycles=4000)
    await env.fabric.link_up(timeout_cycles=2000)
    await ClockCycles(env.dut.clk, 300)

    late = watch.after_loss(flits, set(lines) | {read_address})
    env.log.info("W at %d, acknowledge falls at T + %d, links down %s up %s, SAFE after %s; B %s, R %s, "
                 "requests on the new link %s", start, k, watch.downs, watch.ups, took,
                 [bm.RESP_NAMES.get(handle.bresp) for handle in writes],
                 [bm.RESP_NAMES.get(resp) for resp in read.rresp], [(cycle, str(msg)) for cycle, msg in late])
    for cycle, msg in late:
        env.error(f"{msg} at cycle {cycle} on the link brought up after the loss")
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the link came back")
    await env.finish(check_status=False)
