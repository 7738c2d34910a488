import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 600


def traffic(env, rng, count, base):
    for _ in range(count):
        if rng.random() < 0.6:
            awid = rng.randrange(8)
            shape = random_burst(rng, base + 0x2000 * awid, 0x2000)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
        else:
            env.read(arid=rng.randrange(8), **random_burst(rng, base + 0x4_0000, 0x4000))


async def first_cycle_access(env, base):
    """Present a write, a read and a register read in the first cycle after reset."""
    write = env.write(awid=1, addr=base, length=2)
    read = env.read(arid=1, addr=base + 0x1000, length=2)
    ident = await env.reg_read(bm.REG_ID)
    if ident >> 16 != bm.ID_MAGIC:
        env.error(f"ID reads {ident:#x} in the first access after reset")
    await write.wait()
    await read.wait()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def access_in_first_cycle_after_reset(dut):
    env = X1Env(dut, seed=61, backpressure=0, gaps=0)
    await env.start(link=False)
    await first_cycle_access(env, 0x10_0000)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_in_mid_traffic(dut):
    env = X1Env(dut, seed=62)
    await env.start()
    rng = random.Random(62)
    for cycles in (150, 400, 37):
        traffic(env, rng, 60, 0x20_0000)
        await ClockCycles(dut.clk, cycles)
        await env.reset(link_up=False)
        await first_cycle_access(env, 0x30_0000 + 0x1_0000 * cycles)
    traffic(env, rng, 40, 0x40_0000)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_with_snoops_outstanding(dut):
    env = X1Env(dut, seed=63)
    await env.start()
    rng = random.Random(63)
    cpus = [env.add_cpu(agent) for agent in (1, 2)]
    shared = [0x50_0000 + 64 * line for line in range(4)]
    for _ in range(30):
        rng.choice(cpus).write(rng.choice(shared) + 32, env.random_bytes(32))
    for _ in range(30):
        env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=1)

    # Reset as soon as the first snoop response leaves
    await env.fabric.wait_for(lambda: env.fabric.link.counts["srsp"] > 0, 20000, "a snoop response")
    await env.reset(link_up=False)
    await first_cycle_access(env, 0x60_0000)
    for _ in range(20):
        env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=1)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.finish()


@cocotb.parametrize(seed=[301, 307, 315])
@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def random_resets(dut, seed):
    rng = random.Random(seed)
    env = X1Env(dut, seed=seed, backpressure=rng.choice((0, 0.3)), gaps=rng.choice((0, 0.3)))
    await env.start()
    cpus = [env.add_cpu(agent) for agent in (5, 6)]
    shared = [0x50_0000 + 64 * line for line in range(4)]
    env.shared_lines = set(shared)

    # Resets from one to seven cycles long at random points, CPUs on shared lines throughout
    for number in range(3):
        for _ in range(40):
            draw = rng.random()
            if draw < 0.4:
                awid = rng.randrange(8)
                shape = random_burst(rng, 0x20_0000 + 0x2000 * awid, 0x2000)
                env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
            elif draw < 0.55:
                env.write(awid=rng.randrange(8), addr=rng.choice(shared), length=1)
            elif draw < 0.65:
                rng.choice(cpus).write(rng.choice(shared) + 32, env.random_bytes(16))
            else:
                env.read(arid=rng.randrange(8), **random_burst(rng, 0x40_0000, 0x4000))
        await ClockCycles(dut.clk, rng.randrange(5, 400))
        await env.reset(cycles=rng.randrange(1, 8), link_up=False)
        if rng.random() < 0.5:
            await first_cycle_access(env, 0x60_0000 + 0x1000 * number)
    await env.wait_all()
    env.check_memory()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 30000, "CPU programs")
    await env.finish()
