import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env, random_burst

LIMIT_US = 800
HELD = 0
OTHERS = [port for port in range(PORTS) if port != HELD]
HOLD_CYCLES = 6000
# More bursts than the whole write and read burst slot pools, so only the caps protect the others
HELD_WRITES = 110
HELD_READS = 70


def base_of(port):
    return 0x100_0000 * (port + 1)


def other_traffic(env, rng, count, reads=True):
    for _ in range(count):
        port = rng.choice(OTHERS)
        if reads and rng.random() < 0.4:
            env.read(arid=rng.randrange(16), port=port,
                     **random_burst(rng, base_of(port) + 0x10_0000, 0x4000, max_length=8))
        else:
            awid = rng.randrange(16)
            env.write(awid=awid, port=port,
                      **random_burst(rng, base_of(port) + 0x1000 * awid, 0x1000, max_length=8))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bready_low_on_one_port(dut):
    env = X4Env(dut, seed=121)
    await env.start()
    rng = random.Random(121)
    env.hold_ready(HELD, b=True)

    for number in range(HELD_WRITES):
        env.write(awid=number % 16, addr=base_of(HELD) + 64 * number, length=4, port=HELD)
    await ClockCycles(dut.clk, 1500)
    other_traffic(env, rng, 160)
    start = env.fabric.now()
    await env.wait_all(timeout_cycles=HOLD_CYCLES, ports=OTHERS)
    took = env.fabric.now() - start
    dut._log.info("ports %s finished %d bursts in %d cycles while port %d held BREADY low",
                  OTHERS, 160, took, HELD)
    if env.ports[HELD].b_cycles:
        env.error(f"port {HELD} completed a B handshake with BREADY held low")

    env.hold_ready(HELD, b=False)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rready_low_on_one_port(dut):
    env = X4Env(dut, seed=122)
    await env.start()
    rng = random.Random(122)
    env.hold_ready(HELD, r=True)

    for number in range(HELD_READS):
        env.read(arid=number % 16, addr=base_of(HELD) + 128 * number, length=8, port=HELD)
    await ClockCycles(dut.clk, 1500)
    other_traffic(env, rng, 160)
    start = env.fabric.now()
    await env.wait_all(timeout_cycles=HOLD_CYCLES, ports=OTHERS)
    took = env.fabric.now() - start
    dut._log.info("ports %s finished %d bursts in %d cycles while port %d held RREADY low",
                  OTHERS, 160, took, HELD)
    if env.ports[HELD].r_beat_cycles:
        env.error(f"port {HELD} completed an R handshake with RREADY held low")

    env.hold_ready(HELD, r=False)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def both_ready_low_on_one_port(dut):
    env = X4Env(dut, seed=123)
    await env.start()
    rng = random.Random(123)
    env.hold_ready(HELD, b=True, r=True)
    for number in range(HELD_WRITES):
        env.write(awid=number % 16, addr=base_of(HELD) + 64 * number, length=4, port=HELD)
        if number < HELD_READS:
            env.read(arid=number % 16, addr=base_of(HELD) + 0x8000 + 64 * number, length=4,
                     port=HELD)
    await ClockCycles(dut.clk, 1500)
    other_traffic(env, rng, 160)
    await env.wait_all(timeout_cycles=HOLD_CYCLES, ports=OTHERS)
    env.hold_ready(HELD, b=False, r=False)
    await env.wait_all()
    env.check_memory()
    await env.finish()
