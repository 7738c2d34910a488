import cocotb

from dv.env import hn_scenarios as scenarios
from dv.env.hn_env import HnEnv

LIMIT_US = 3000


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def few_lines_with_backpressure(dut):
    """Three CPUs and the bridge on six lines, every credit and memory channel stalling at random."""
    lines = scenarios.hot_lines()
    env = HnEnv(dut, seed=11, lines=lines, cpu_rate=0.3)
    stats = await scenarios.random_traffic(env, 4000, 0.2, lines)
    assert stats["snoops"] > 20, f"only {stats['snoops']} snoops on six shared lines"


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def many_lines_with_backpressure(dut):
    """The same mix over 600 lines, so most requests miss in the filter and take a new way."""
    lines = scenarios.wide_lines()
    env = HnEnv(dut, seed=12, lines=lines, cpu_rate=0.4, interleave=0.3)
    await scenarios.random_traffic(env, 4000, 0.3, lines)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hot_lines_slow_memory(dut):
    """Three lines with memory answering after 120 cycles, so reads meet writes still on their way."""
    lines = scenarios.hot_lines(3)
    env = HnEnv(dut, seed=13, lines=lines, cpu_rate=0.3, latency=120, credit_stall=0.5, send_stall=0.3)
    await scenarios.random_traffic(env, 3000, 0.3, lines)
