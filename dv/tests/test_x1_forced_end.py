import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT
from dv.tests.flush_common import (
    NEVER,
    SAFE_LIMIT_CYCLES,
    b_order_scenario,
    credit_options,
    poll_safe,
    start_flush,
    waiting_line_scenario,
    watched,
)

LIMIT_US = 400


# A LINE WAITING BEHIND A PARKED TRACKER
@cocotb.parametrize(case=[(0, NEVER), (150, NEVER), (300, NEVER), (150, 2500)])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def waiting_line_dropped_at_forced_end(dut, case):
    """Two IDs write one line; the first get-ownership is not answered before the flush limit."""
    limit, grant_delay = case
    env = X1Env(dut, seed=601 + limit, backpressure=0, gaps=0)
    await env.start()
    await waiting_line_scenario(env, limit, grant_delay)


# A B AHEAD OF ITS WRITE-LINE AT A FORCED END
@cocotb.parametrize(form=["rel", "dato"], limit=[1, 77, 150], back=[0, 200])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def b_waits_for_write_line_at_forced_end(dut, form, limit, back):
    """24 one-line writes on eight IDs; release or DAT out credits run dry before CMD.flush."""
    env = X1Env(dut, seed=611 + limit + back, backpressure=0, gaps=0, home_options=credit_options(form))
    await env.start()
    await b_order_scenario(env, form, limit, back)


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
