import cocotb

from dv.env import hn_scenarios as scenarios
from dv.env.hn_env import HnEnv

LIMIT_US = 3000


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bring_up_after_reset(dut):
    """Every acknowledge rises after the reset walk, and every credit pool is granted in full."""
    up = await scenarios.link_bring_up(HnEnv(dut, seed=50))
    dut._log.info("links up %s cycles after reset", up)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_down_of_each_agent(dut):
    """Each agent in turn drops its link request in mid-traffic and sends a read on the first credit back."""
    lines = scenarios.hot_lines(6)
    env = HnEnv(dut, seed=51, lines=lines, cpu_rate=0.3)
    await scenarios.link_down_each_agent(env, lines)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def agent_offline_register(dut):
    """AGENT_OFFLINE takes each agent down in mid-traffic; a read leaves on the first credit after it clears."""
    lines = scenarios.hot_lines(6)
    env = HnEnv(dut, seed=53, lines=lines, cpu_rate=0.3)
    await scenarios.offline_each_agent(env, lines)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_of_the_home(dut):
    """The home is reset in mid-traffic; a read leaves on the first credit after the links return."""
    lines = scenarios.hot_lines(6)
    env = HnEnv(dut, seed=52, lines=lines, cpu_rate=0.3)
    await scenarios.reset_mid_traffic(env, lines)
