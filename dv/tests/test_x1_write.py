import random

import cocotb

from dv.env.env import X1Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 400
FULL = (1 << 32) - 1


async def settle(env):
    await env.wait_all()
    checked = env.check_memory()
    await env.finish()
    return checked


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def full_line_writes(dut):
    env = X1Env(dut, seed=11)
    await env.start()
    for number in range(24):
        env.write(awid=number % 4, addr=0x10_0000 + 64 * number, length=2)
    for number in range(8):
        env.write(awid=7, addr=0x20_0000 + 256 * number, length=8)
    assert await settle(env) == 24 + 32


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def partial_narrow_unaligned_writes(dut):
    env = X1Env(dut, seed=12)
    await env.start()
    rng = random.Random(12)

    # Partial strobes on full-width beats
    for number in range(8):
        env.write(awid=1, addr=0x30_0000 + 64 * number, length=2,
                  strobes=[rng.getrandbits(32) | 1, rng.getrandbits(32)])

    # Every narrow size at aligned and unaligned starts
    base = 0x31_0000
    for size in range(5):
        for offset in (0, 1, 3, 17, 31, 62):
            addr = base + offset
            env.write(awid=2, addr=addr, length=5, size=size)
            base += 0x200

    # Unaligned full-width bursts that cross lines, as a 2-byte-offset frame would
    for number in range(6):
        env.write(awid=3, addr=0x32_0000 + 0x1000 * number + 2 + 7 * number, length=9)
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def zero_strobes_across_a_line_boundary(dut):
    env = X1Env(dut, seed=13)
    await env.start()

    # Two beats over two lines; the first line's beat carries no strobes
    handle = env.write(awid=5, addr=0x40_0020, length=2, strobes=[0, FULL])
    assert handle.expect.null_pieces == 1 and len(handle.expect.lines) == 1

    # Four beats over three lines with the middle line empty
    env.write(awid=5, addr=0x40_4020, length=4, strobes=[FULL, 0, 0, FULL])

    # Unaligned start, zero strobes on the second line only
    env.write(awid=5, addr=0x40_1010, length=3, strobes=[FULL, 0, 0])

    # A burst with no strobe at all writes nothing and still completes OKAY
    empty = env.write(awid=6, addr=0x40_2000, length=4, strobes=[0, 0, 0, 0])
    assert not empty.expect.lines

    # Zero strobes in the middle of one line
    env.write(awid=5, addr=0x40_3000, length=2, size=5, strobes=[0, FULL])
    before = {line: env.home.read_line(line)
              for line in (0x40_0000, 0x40_1040, 0x40_2000, 0x40_2040, 0x40_4040)}
    await settle(env)
    for line, data in before.items():
        if env.home.read_line(line) != data:
            env.error(f"line {line:#x} changed although its strobes were zero")
    assert not env.errors, env.errors


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def wrap_and_fixed_writes(dut):
    env = X1Env(dut, seed=14)
    await env.start()

    # WRAP bursts whose wrap point falls inside a line, and ones that span lines
    base = 0x50_0000
    for size in (2, 3, 4, 5):
        for length in (2, 4, 8, 16):
            span = (1 << size) * length
            env.write(awid=8, addr=base + span // 2, length=length, size=size, burst=bm.WRAP)
            base += 0x400

    # FIXED bursts: every beat lands on the same bytes, later strobes win
    rng = random.Random(14)
    for size in range(6):
        for length in (1, 3, 16):
            env.write(awid=9, addr=0x51_0000 + 0x100 * (size * 4 + length % 4) + (1 << size),
                      length=length, size=size, burst=bm.FIXED,
                      strobes=[rng.getrandbits(32) for _ in range(length)])
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def many_ids_interleaved(dut):
    env = X1Env(dut, seed=15, backpressure=0.5)
    await env.start()
    rng = random.Random(15)
    for number in range(96):
        awid = rng.randrange(64)
        # Each ID writes its own region, so the final image is defined
        env.write(awid=awid, addr=0x60_0000 + 0x1000 * awid + 64 * rng.randrange(16),
                  length=rng.choice((1, 2, 4)))
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def random_writes(dut):
    env = X1Env(dut, seed=16)
    await env.start()
    rng = random.Random(16)
    for _ in range(160):
        awid = rng.randrange(8)
        shape = random_burst(rng, 0x70_0000 + 0x2000 * awid, 0x2000)
        env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def attributes_and_exclusive_access(dut):
    env = X1Env(dut, seed=17)
    await env.start()
    rng = random.Random(17)

    # Attributes are carried for parity only; an exclusive access gets OKAY, never EXOKAY
    for number in range(16):
        attrs = dict(lock=number % 2, cache=rng.randrange(16), prot=rng.randrange(8),
                     qos=rng.randrange(16))
        env.write(awid=number % 4, addr=0x90_0000 + 0x100 * number, length=2, **attrs)
        env.read(arid=number % 4, addr=0x91_0000 + 0x100 * number, length=2, **attrs)
    await settle(env)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def page_bursts(dut):
    env = X1Env(dut, seed=18, backpressure=0.2)
    await env.start()

    # 128 beats of 32 bytes fill a 4 KiB page, 64 lines per burst
    for number in range(3):
        env.write(awid=number, addr=0xA0_0000 + 0x1000 * number, length=128)
    for number in range(2):
        env.read(arid=8 + number, addr=0xB0_0000 + 0x1000 * number, length=128)
    await env.wait_all(timeout_cycles=40000)
    env.check_memory()
    for number in range(3):
        env.read(arid=number, addr=0xA0_0000 + 0x1000 * number, length=128)
    await env.finish()
