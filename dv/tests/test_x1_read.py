import random

import cocotb

from dv.env.env import X1Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 400


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def full_line_reads(dut):
    env = X1Env(dut, seed=21)
    await env.start()
    for number in range(24):
        env.read(arid=number % 4, addr=0x10_0000 + 64 * number, length=2)
    for number in range(6):
        env.read(arid=9, addr=0x20_0000 + 512 * number, length=16)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def narrow_and_unaligned_reads(dut):
    env = X1Env(dut, seed=22)
    await env.start()
    base = 0x31_0000
    for size in range(6):
        for offset in (0, 1, 5, 31, 33, 63):
            env.read(arid=size, addr=base + offset, length=7, size=size)
            base += 0x400
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def wrap_and_fixed_reads(dut):
    env = X1Env(dut, seed=23)
    await env.start()
    base = 0x50_0000
    for size in (0, 2, 4, 5):
        for length in (2, 4, 8, 16):
            span = (1 << size) * length
            env.read(arid=10, addr=base + span // 2, length=length, size=size, burst=bm.WRAP)
            base += 0x400
    for size in (0, 3, 5):
        for length in (1, 4, 16):
            env.read(arid=11, addr=0x51_0000 + 0x40 * length + (3 << size) % 64, length=length,
                     size=size, burst=bm.FIXED)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def many_ids_interleave_at_pieces(dut):
    env = X1Env(dut, seed=24, backpressure=0.4)
    await env.start()
    rng = random.Random(24)
    for number in range(80):
        env.read(arid=rng.randrange(64), addr=0x60_0000 + 0x100 * number + rng.choice((0, 8, 32)),
                 length=rng.choice((1, 2, 4, 6)))
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_after_write(dut):
    env = X1Env(dut, seed=25)
    await env.start()
    rng = random.Random(25)
    shapes = []
    for number in range(24):
        shape = random_burst(rng, 0x70_0000 + 0x1000 * number, 0x1000, bursts=(bm.INCR, bm.WRAP))
        shapes.append(shape)
        env.write(awid=number % 8, strobes=random_strobes(rng, shape["length"]), **shape)
    await env.wait_all()
    env.check_memory()

    # A read issued after the write's B sees the write
    for number, shape in enumerate(shapes):
        env.read(arid=number % 8, **shape)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def random_reads(dut):
    env = X1Env(dut, seed=26)
    await env.start()
    rng = random.Random(26)
    for _ in range(160):
        env.read(arid=rng.randrange(16), **random_burst(rng, 0x80_0000, 0x8000, max_length=32))
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reads_race_writes(dut):
    env = X1Env(dut, seed=27, backpressure=0.3)
    await env.start()
    rng = random.Random(27)

    # Order is free, but every line read must be one whole state of that line at the home
    lines = [0x90_0000 + 64 * line for line in range(6)]
    for _ in range(120):
        line = rng.choice(lines)
        if rng.random() < 0.5:
            env.write(awid=rng.randrange(8), addr=line + 8 * rng.randrange(4), length=rng.choice((1, 2)),
                      size=rng.choice((3, 5)))
        else:
            env.read(arid=rng.randrange(8), addr=line, length=2, racy=True)
    await env.finish()
