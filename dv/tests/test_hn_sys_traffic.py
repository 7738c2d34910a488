import random

import cocotb

from dv.env.hn_sys_env import HnSysEnv
from dv.model import bridge as bm

LIMIT_US = 3000
BASE = 0x20_0000
IDS = (1, 2, 3, 4, 5)


def shared_lines(count, base=BASE):
    return [base + 64 * index for index in range(count)]


async def bridge_traffic(env, rng, lines, bursts, reads_every=3, max_gap=6):
    for number in range(bursts):
        env.random_write(rng, lines, IDS)
        if number % reads_every == 0:
            env.random_read(rng, lines, IDS)
        await env.cycles(rng.randrange(max_gap))


def check_contention(env, stats):
    bridge = env.core.agents[0].stats
    if not bridge["pending"] + bridge["returned"]:
        env.error(f"the bridge was never snooped, so CPUs and the bridge never met on a line: {bridge}")
    if not sum(cpu["ops"] for cpu in stats["cpu"]):
        env.error("the CPU models issued no request")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def shared_lines_per_id(dut):
    """The bridge writes and reads 16 lines on five IDs in per-ID mode while three CPUs use them too."""
    lines = shared_lines(16)
    env = HnSysEnv(dut, seed=101, lines=lines, cpu_rate=0.25)
    await env.start()
    await bridge_traffic(env, random.Random(101), lines, 240)
    stats = await env.finish_system()
    check_contention(env, stats)
    if env.errors:
        raise AssertionError("\n".join(env.errors[:20]))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hot_lines_per_port(dut):
    """Per-port strict mode on six hot lines, CPUs busy and memory slow, so every write meets a CPU."""
    lines = shared_lines(6, base=BASE + 0x1000)
    env = HnSysEnv(dut, seed=102, lines=lines, cpu_rate=0.35,
                   core_options=dict(latency=100, credit_stall=0.3, send_stall=0.2))
    await env.start()
    await env.set_dmode(bm.DMODE_PER_PORT)
    await bridge_traffic(env, random.Random(102), lines, 160, reads_every=4, max_gap=10)
    stats = await env.finish_system()
    check_contention(env, stats)
    if env.errors:
        raise AssertionError("\n".join(env.errors[:20]))
