import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 800
FLUSH_LIMIT = 4000


def base_of(port):
    return 0x100_0000 * (port + 1)


def traffic(env, rng, count, offset=0):
    for _ in range(count):
        port = rng.randrange(PORTS)
        base = base_of(port) + offset
        if rng.random() < 0.6:
            awid = rng.randrange(16)
            shape = random_burst(rng, base + 0x1000 * (awid % 8), 0x1000)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), port=port,
                      **shape)
        else:
            env.read(arid=rng.randrange(16), port=port,
                     **random_burst(rng, base + 0x10_0000, 0x4000))


async def first_cycle_access(env, offset):
    """Present a write and a read on every port, and a register read, in the first cycle after reset."""
    handles = []
    for port in range(PORTS):
        handles.append(env.write(awid=1, addr=base_of(port) + offset, length=4, port=port))
        handles.append(env.read(arid=1, addr=base_of(port) + offset + 0x1000, length=4, port=port))
    ident = await env.reg_read(bm.REG_ID)
    if ident != (bm.ID_MAGIC << 16) | (PORTS << 8) | bm.ID_VERSION:
        env.error(f"ID reads {ident:#x} in the first access after reset")
    for handle in handles:
        await handle.wait()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def access_in_first_cycle_after_reset(dut):
    env = X4Env(dut, seed=141, backpressure=0, gaps=0)
    await env.start(link=False)
    await first_cycle_access(env, 0x2_0000)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    env = X4Env(dut, seed=142)
    await env.start()
    rng = random.Random(142)
    for cycles in (150, 400, 37):
        traffic(env, rng, 80)
        await ClockCycles(dut.clk, cycles)
        await env.reset(link_up=False)
        await first_cycle_access(env, 0x3_0000 + 0x1_0000 * (cycles % 7))
    traffic(env, rng, 60, offset=0x20_0000)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_under_traffic_and_resume(dut):
    env = X4Env(dut, seed=143)
    await env.start()
    rng = random.Random(143)
    traffic(env, rng, 120)
    await ClockCycles(dut.clk, 150)
    took = await env.flush()
    dut._log.info("flush under traffic on four ports reached the safe state in %d cycles "
                  "(limit %d)", took, FLUSH_LIMIT)
    if took > FLUSH_LIMIT:
        env.error(f"flush took {took} cycles, the limit is {FLUSH_LIMIT}")

    # The AXI side ends at the masters' pace; new requests on every port are refused
    await env.wait_all()
    for port in range(PORTS):
        refused = env.write(awid=3, addr=base_of(port) + 0x40_0000, length=4, port=port)
        env.read(arid=3, addr=base_of(port) + 0x40_0000, length=4, port=port)
        assert refused.expect.resp == {bm.SLVERR}
    await env.wait_all()
    env.check_memory()
    await env.check_failed_domains()
    await env.resume()
    traffic(env, rng, 60, offset=0x30_0000)
    await env.wait_all()
    env.check_memory()
    await env.finish()
