import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_RD_ONCE
from dv.tests.rdresume_common import check_no_okay_after_flush_error

LIMIT_US = 400
LINE = 0x40
BEATS_PER_LINE = 2
SAFE_HOLD_CYCLES = 200
RESUMED_HOLD_CYCLES = 100


# HELPERS
async def flush_and_resume_with_rready_low(env, handles, flits=None, read_onces=0):
    """Flush as the bursts are split, stay in the safe state and resume, with RREADY low."""
    await env.fabric.wait_for(lambda: all(h.ar_cycle is not None for h in handles), 500,
                              "every long burst accepted")
    if read_onces:
        await env.fabric.wait_for(
            lambda: len(flits.messages("req", OP_RD_ONCE)) >= read_onces, 500,
            f"{read_onces} read-onces sent")
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    await env.wait_state(bm.STATE_SAFE)
    await ClockCycles(env.dut.clk, SAFE_HOLD_CYCLES)
    await env.resume()
    await ClockCycles(env.dut.clk, RESUMED_HOLD_CYCLES)


# ONE BURST LONGER THAN THE TRACKER POOL
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def burst_split_across_a_flush_and_resume(dut):
    """A 64-line burst with RREADY low through the flush, the safe state and the resume."""
    env = X1Env(dut, seed=511, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    env.r_sink.clear_pause_generator()
    env.r_sink.pause = True

    # Eight pieces take a tracker before the flush
    handle = env.read(arid=3, addr=0x90_0000, length=64 * BEATS_PER_LINE)
    await flush_and_resume_with_rready_low(env, [handle], flits, read_onces=8)
    resumed = env.fabric.now()
    env.r_sink.pause = False
    await env.wait_all(timeout_cycles=8000)

    late = [seen for seen, _ in flits.messages("req", OP_RD_ONCE) if seen >= resumed]
    dut._log.info("%d read-onces in all, %d after the resume",
                  len(flits.messages("req", OP_RD_ONCE)), len(late))
    check_no_okay_after_flush_error(env, handle, "64-line burst", BEATS_PER_LINE)

    # A burst accepted after the resume is performed
    after = env.read(arid=3, addr=0x91_0000, length=4 * BEATS_PER_LINE)
    await env.wait_all()
    if after.rresp != [bm.OKAY] * after.expect.length:
        env.error(f"burst after the resume answered {after.rresp}")
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()


# BURSTS OF SEVERAL IDS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bursts_of_three_ids_across_a_flush_and_resume(dut):
    """Three 32-line bursts of three IDs with RREADY low through the flush and the resume."""
    env = X1Env(dut, seed=512, backpressure=0, gaps=0)
    await env.start()
    env.r_sink.clear_pause_generator()
    env.r_sink.pause = True

    handles = [env.read(arid=8 + number, addr=0x92_0000 + 0x1000 * number,
                        length=32 * BEATS_PER_LINE) for number in range(3)]
    await flush_and_resume_with_rready_low(env, handles)
    env.r_sink.pause = False
    await env.wait_all(timeout_cycles=8000)

    # The later bursts may have had no piece in the engine before the resume, so only a burst
    # with a SLVERR piece is held to the rule.
    check_no_okay_after_flush_error(env, handles[0], "first 32-line burst", BEATS_PER_LINE)
    for number, handle in enumerate(handles[1:], start=1):
        if bm.SLVERR in handle.rresp:
            check_no_okay_after_flush_error(env, handle, f"32-line burst {number}", BEATS_PER_LINE)
        else:
            dut._log.info("32-line burst %d: every beat OKAY", number)
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()
