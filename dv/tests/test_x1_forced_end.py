import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RELEASE, OP_WR_LINE

LIMIT_US = 400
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
    """Cycle of every write-line with the cycles of its two data beats, paired by order."""
    lines = flits.messages("req", OP_WR_LINE)
    beats = [cycle for cycle, channel, _ in flits.flits if channel == "dato"]
    paired = []
    for number, (cycle, msg) in enumerate(lines):
        paired.append((msg.line, cycle, beats[2 * number:2 * number + 2]))
    return paired


# A LINE WAITING BEHIND A PARKED TRACKER
@cocotb.parametrize(case=[(0, NEVER), (150, NEVER), (300, NEVER), (150, 2500)])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def waiting_line_dropped_at_forced_end(dut, case):
    """Two IDs write one line; the first get-ownership is not answered before the flush limit."""
    limit, grant_delay = case
    env = X1Env(dut, seed=601 + limit, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    line = 0x76_0000
    env.home.delay_next(OP_GRANT, line, grant_delay)
    first = env.write(awid=0, addr=line, length=2)
    second = env.write(awid=1, addr=line, length=2)
    await watched(env, lambda: flits.messages("req", OP_GET_OWN, line) and second.w_done_cycle is not None,
                  500, "the first get-ownership and the second line's W data")
    await ClockCycles(dut.clk, 20)
    asked_before = len(flits.messages("req", OP_GET_OWN, line))
    if asked_before != 1:
        env.error(f"{asked_before} get-ownerships of {line:#x} before the flush, one wanted")

    start = await start_flush(env, limit)
    for handle in (first, second):
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    took = await poll_safe(env, start, SAFE_LIMIT_CYCLES + 600)
    dut._log.info("flush limit %d, grant delayed %d: SAFE %s cycles after CMD.flush", limit, grant_delay, took)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES + 600} cycles after CMD.flush (limit {limit})")
    elif took > limit + FORCED_END_MARGIN:
        env.error(f"SAFE {took} cycles after CMD.flush, flush limit {limit}; the flush is complete "
                  f"once the first tracker is parked and the waiting line is dropped")
    if took is not None and took > SAFE_LIMIT_CYCLES:
        env.error(f"flush took {took} cycles, more than {SAFE_LIMIT_CYCLES}")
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
@cocotb.parametrize(form=["rel", "dato"], limit=[1, 77, 150], back=[0, 200])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def b_waits_for_write_line_at_forced_end(dut, form, limit, back):
    """24 one-line writes on eight IDs; release or DAT out credits run dry before CMD.flush."""
    held = 2
    options = dict(req_credits=32, rel_credits=held) if form == "rel" else dict(dato_credits=2 * held)
    env = X1Env(dut, seed=611 + limit + back, backpressure=0, gaps=0, home_options=options)
    await env.start()
    flits = FlitLog(env.fabric)
    link = env.fabric.link
    await watched(env, lambda: link.held[form] == env.home.grants[form], 200, f"the {form} credits")
    link.withhold.add(form)
    handles = []
    for number in range(24):
        handles.append(env.write(awid=number % 8, addr=0x58_4000 + 0x40 * number, length=2))
    await watched(env, lambda: len(flits.messages("rsp", OP_GRANT)) >= 24, 1500, "24 grants")
    await ClockCycles(dut.clk, 10)

    start = await start_flush(env, limit)
    env.allowed_faults.update(FORCED_END_FAULTS)
    env.checkers.strict_seq = False
    await ClockCycles(dut.clk, max(0, start + limit + back - env.fabric.now()))
    link.withhold.discard(form)
    took = await poll_safe(env, start, SAFE_LIMIT_CYCLES)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after CMD.flush")
    await env.wait_all(timeout_cycles=8000)
    await ClockCycles(dut.clk, 50)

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
    dut._log.info("%s credits withheld, flush at %d, limit %d, credits back %d cycles later: SAFE after %s, "
                  "%d bursts answered before their write-line and data left", form, start, limit, back, took,
                  len(early))
    for text in early[:8]:
        env.error(f"B before its write-line and data beats left the bridge: {text}")
    await env.finish(check_status=False)


# A GRANT WITH ERROR STATUS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def error_grant_sends_nothing_more(dut):
    """A full-line write whose grant carries err: no release or write-line of the line follows."""
    env = X1Env(dut, seed=621, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    line = 0x77_0000
    env.home.fail_next(OP_GRANT, line)
    handle = env.write(awid=5, addr=line, length=2)
    env.model.line_failed(handle.expect)
    handle.expect.lines = []
    await handle.wait()
    await ClockCycles(dut.clk, 100)
    grants = flits.messages("rsp", OP_GRANT, line)
    after = [(cycle, msg) for cycle, msg in flits.messages("req", line=line)
             if grants and cycle > grants[0][0]]
    dut._log.info("grant with err at %s, REQ flits of the line after it: %s",
                  grants[0][0] if grants else None, [(cycle, str(msg)) for cycle, msg in after])
    if not grants or not grants[0][1].err:
        env.error("no grant with error status was sent")
    for cycle, msg in after:
        env.error(f"{msg} at cycle {cycle} after the grant with error status")
    if env.home.stale:
        env.error(f"the home counted {env.home.stale} stale release-class messages")
    env.expect_fault(bm.FC_GRANT_ERR)
    await env.finish()


# A LATE GRANT AROUND THE FLUSH LIMIT
GRANT_OFFSETS = list(range(-2, 13))


@cocotb.parametrize(offset=GRANT_OFFSETS)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def late_grant_raises_no_link_fault(dut, offset):
    """Grants of three writes reach the pins offset cycles after the flush limit; the bridge cycles its own link."""
    limit = 100
    env = X1Env(dut, seed=633 + offset, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    lines = [0x78_0000 + 0x40 * number for number in range(3)]
    for line in lines:
        env.home.delay_next(OP_GRANT, line, NEVER)
    handles = [env.write(awid=number, addr=line, length=2) for number, line in enumerate(lines)]
    await watched(env, lambda: len(flits.messages("req", OP_GET_OWN)) == 3, 500, "three get-ownerships")
    await watched(env, lambda: sum(1 for entry in env.home.deferred if entry[1] == 0) == 3, 500,
                  "three grants held at the home")
    start = await start_flush(env, limit)
    for handle in handles:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []

    # A grant leaves the home's deferred list at its due cycle and reaches the pins after the
    # home's latency toward the bridge and the fabric agent's own cycle
    due = start + limit + offset - env.home.from_latency - 1
    env.home.deferred = [(due, *entry[1:]) if entry[1] == 0 else entry for entry in env.home.deferred]
    took = await poll_safe(env, start, SAFE_LIMIT_CYCLES)
    grants = [cycle for cycle, _ in flits.messages("rsp", OP_GRANT)]
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after CMD.flush")
    await env.wait_all(timeout_cycles=6000)
    await watched(env, lambda: env.fabric.link.counts["link_down"] >= 1 and env.fabric.link.up, 3000,
                  "the link cycled after the forced end")
    await ClockCycles(dut.clk, 40)
    dut._log.info("flush at %d, limit %d, grants on the pins at %s (limit + %s), link down by %s, "
                  "fault events %s", start, limit, grants, [cycle - start - limit for cycle in grants],
                  env.fabric.link.down_reason, env.fault_events)
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} shows no forced end")
    env.allowed_faults.update({19, 20, 21})
    env.checkers.strict_seq = False
    await env.finish(check_status=False)
    released = {msg.line for _, msg in flits.messages("req", OP_RELEASE)}
    dut._log.info("releases sent for %s", sorted(hex(line) for line in released))
