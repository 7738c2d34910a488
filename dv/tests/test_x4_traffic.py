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


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reads_race_writes_on_every_port(dut):
    """Every port writes and reads the same six lines. Order is free, but each read piece must
    return one whole state of its line at the home, from the AR on."""
    env = X4Env(dut, seed=115, backpressure=0.3)
    await env.start()
    rng = random.Random(115)
    lines = [0x90_0000 + 64 * line for line in range(6)]
    env.shared_lines = set(lines)
    for _ in range(200):
        port = rng.randrange(PORTS)
        line = rng.choice(lines)
        draw = rng.random()
        if draw < 0.5:
            env.write(awid=rng.randrange(8), addr=line + 8 * rng.randrange(4),
                      length=rng.choice((1, 2)), size=rng.choice((3, 4)), port=port)
        elif draw < 0.8:
            env.read(arid=rng.randrange(8), addr=line, length=4, port=port)
        else:
            # Two pieces of one line, each with its own read-once
            env.read(arid=rng.randrange(8), addr=line + 32, length=4, burst=bm.WRAP, port=port)
    await env.wait_all()
    dut._log.info("%d read pieces saw a write land after their AR", env.races_seen)
    if env.races_seen == 0:
        env.error("no read saw a write that landed after its AR, so no race was reached")
    await env.finish()
