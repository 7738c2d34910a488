import random

import cocotb

from dv.env.env_x4 import DATA_BYTES, PORTS, X4Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 600
FULL = (1 << DATA_BYTES) - 1


async def settle(env):
    await env.wait_all()
    checked = env.check_memory()
    await env.finish()
    return checked


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def full_line_writes_on_every_port(dut):
    env = X4Env(dut, seed=111)
    await env.start()
    for port in range(PORTS):
        base = 0x100_0000 * (port + 1)
        for number in range(16):
            env.write(awid=number % 4, addr=base + 64 * number, length=4, port=port)
        for number in range(4):
            env.write(awid=9, addr=base + 0x10_0000 + 256 * number, length=16, port=port)
    assert await settle(env) == PORTS * (16 + 16)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def partial_and_narrow_writes_on_every_port(dut):
    env = X4Env(dut, seed=112)
    await env.start()
    rng = random.Random(112)
    for port in range(PORTS):
        base = 0x100_0000 * (port + 1)

        # Partial strobes on full-width beats
        for number in range(6):
            env.write(awid=1, addr=base + 64 * number, length=4,
                      strobes=[rng.getrandbits(16) | 1] + [rng.getrandbits(16) for _ in range(3)],
                      port=port)

        # Every narrow size at aligned and unaligned starts
        addr = base + 0x1_0000
        for size in range(4):
            for offset in (0, 1, 3, 15, 17, 62):
                env.write(awid=2, addr=addr + offset, length=5, size=size, port=port)
                addr += 0x200

        # Unaligned bursts across lines, with a line of zero strobes
        for number in range(4):
            env.write(awid=3, addr=base + 0x2_0000 + 0x1000 * number + 2 + 7 * number, length=9,
                      port=port)
        env.write(awid=4, addr=base + 0x3_0020, length=6, strobes=[FULL, FULL, 0, 0, 0, 0],
                  port=port)
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reads_on_every_port(dut):
    env = X4Env(dut, seed=113)
    await env.start()
    rng = random.Random(113)
    for port in range(PORTS):
        base = 0x100_0000 * (port + 1)
        for number in range(8):
            env.read(arid=number % 4, addr=base + 64 * number, length=4, port=port)
        env.read(arid=5, addr=base + 0x1000, length=32, port=port)
        for size in range(5):
            env.read(arid=6, addr=base + 0x2000 + 3 * size, length=7, size=size, port=port)
        for _ in range(6):
            env.read(arid=rng.randrange(16), port=port,
                     **random_burst(rng, base + 0x4000, 0x2000))
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def mixed_random_traffic_on_every_port(dut):
    env = X4Env(dut, seed=114)
    await env.start()
    rng = random.Random(114)
    modes = [bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED, bm.DMODE_PER_ID]
    for port, mode in enumerate(modes):
        await env.set_dmode(mode, apply=False, port=port)
    await env.apply()
    for _ in range(240):
        port = rng.randrange(PORTS)
        base = 0x100_0000 * (port + 1)
        if rng.random() < 0.6:
            awid = rng.randrange(16)
            shape = random_burst(rng, base + 0x1000 * (awid % 8), 0x1000)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), port=port,
                      **shape)
        else:
            env.read(arid=rng.randrange(16), port=port,
                     **random_burst(rng, base + 0x10_0000, 0x4000))
    await settle(env)
