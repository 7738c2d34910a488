import cocotb

from dv.env import hn_scenarios as scenarios
from dv.env.hn_env import HnEnv

LIMIT_US = 2000


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def every_way_busy(dut):
    """A ninth line of a set waits while all eight ways have a transaction, then evicts one."""
    await scenarios.full_set(HnEnv(dut, seed=41))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def crowded_sets(dut):
    """Random traffic on 24 lines packed into two sets, so requests keep evicting one another."""
    lines = scenarios.crowded_lines()
    env = HnEnv(dut, seed=42, lines=lines, cpu_rate=0.4)
    stats = await scenarios.random_traffic(env, 3000, 0.3, lines)
    assert stats["evictions"] > 5, f"only {stats['evictions']} evictions on two crowded sets"
