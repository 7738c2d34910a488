import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import X4Env, qos_value
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_RD_ONCE
from dv.tests.rdresume_common import check_no_okay_after_flush_error

LIMIT_US = 400
BEATS_PER_LINE = 4
SAFE_HOLD_CYCLES = 200
RESUMED_HOLD_CYCLES = 100
LONG_PORTS = (0, 2)


# TWO PORTS WITH BURSTS LONGER THAN THEIR CAPS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bursts_split_across_a_flush_and_resume(dut):
    """A 64-line burst on each of two ports, RREADY low through the flush and the resume.

    The two ports get 24 read trackers each, so both bursts stop at their cap and the flush
    meets pieces that have not yet been sent to the engine.
    """
    env = X4Env(dut, seed=911, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    for port in LONG_PORTS:
        await env.set_qos(port, qos_value(1, 12, 24, 24, 16), apply=False)
    await env.apply()
    for port in LONG_PORTS:
        env.hold_ready(port, r=True)

    handles = [env.read(arid=5, addr=0x300_0000 * (port + 1), length=64 * BEATS_PER_LINE,
                        port=port) for port in LONG_PORTS]
    await env.fabric.wait_for(lambda: all(h.ar_cycle is not None for h in handles), 500,
                              "both long bursts accepted")
    # A few pieces take a tracker before the flush
    await env.fabric.wait_for(lambda: len(flits.messages("req", OP_RD_ONCE)) >= 8, 500,
                              "eight read-onces sent")
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    await env.wait_state(bm.STATE_SAFE)
    await ClockCycles(dut.clk, SAFE_HOLD_CYCLES)
    await env.resume()
    await ClockCycles(dut.clk, RESUMED_HOLD_CYCLES)
    for port in LONG_PORTS:
        env.hold_ready(port, r=False)
    await env.wait_all(timeout_cycles=8000)

    for port, handle in zip(LONG_PORTS, handles):
        check_no_okay_after_flush_error(env, handle, f"64-line burst on port {port}", BEATS_PER_LINE)

    # Bursts accepted after the resume are performed
    after = [env.read(arid=6, addr=0x310_0000 * (port + 1), length=2 * BEATS_PER_LINE, port=port)
             for port in range(4)]
    await env.wait_all()
    for port, handle in enumerate(after):
        if handle.rresp != [bm.OKAY] * handle.expect.length:
            env.error(f"burst on port {port} after the resume answered {handle.rresp}")
    await env.fabric.wait_for(lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    await env.finish()
