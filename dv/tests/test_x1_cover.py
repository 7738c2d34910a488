import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.model import bridge as bm

LIMIT_US = 400


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_during_a_flush_is_rejected(dut):
    # A slow home keeps the flush open while grants of the get-ownerships are on their way.
    env = X1Env(dut, seed=71, round_trip=400)
    await env.start()
    for index in range(8):
        env.write(awid=index % 4, addr=0x20_0000 + 0x40 * index, length=2)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] >= 4, 2000, "get-ownerships")

    await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(0, bm.DMODE_RELAXED)
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    state = await env.reg_read(bm.REG_STATE)
    active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
    if state & 3 != bm.STATE_FLUSH:
        env.error(f"STATE {state:#x} right after CMD.flush, expected the flush to be running")
    if (state >> 4) & 7 != bm.APPLY_REJECTED or active != bm.DMODE_PER_ID:
        env.error(f"apply during a flush: STATE {state:#x}, active DMODE {active}")

    # The rejected apply changed nothing and left the port marked for the next one
    await env.wait_state(bm.STATE_SAFE)
    await env.wait_all()
    env.check_memory()
    await env.check_failed_domains()
    await env.resume()
    await env.apply()
    for index in range(4):
        env.write(awid=index, addr=0x21_0000 + 0x40 * index, length=2)
    await ClockCycles(dut.clk, 10)
    await env.finish()
