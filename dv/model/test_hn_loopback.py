import asyncio

import pytest

from dv.env import hn_scenarios as scenarios
from dv.env.hn_core import HnCore, input_names
from dv.model.hn_stub_home import MUTANTS, StubHome

WALK = 30


class Loop:
    """Runs the testbench core against the behavioural home, with the calls of the cocotb environment."""

    def __init__(self, seed=1, mutant=None, **options):
        self.core = HnCore(seed=seed, reset_walk=WALK, **options)
        self.home = StubHome(walk=WALK + 2, mutant=mutant)
        self.out = self.home.out
        self.inputs = dict.fromkeys(input_names(), 0)
        self.rst_n = 0

    def edges(self, count):
        for _ in range(count):
            out = self.home.edge(self.inputs, self.rst_n)
            self.inputs = self.core.step(lambda name: self.out.get(name, 0))
            self.out = out

    async def start(self):
        self.core.begin_reset()
        self.edges(4)
        self.rst_n = 1
        self.edges(1)
        self.core.end_reset()
        await self.wait_for(lambda: all(port.up for port in self.core.ports), 200, "links up")

    async def reset_home(self, cycles=4):
        self.core.begin_reset()
        self.rst_n = 0
        self.edges(cycles)
        self.core.home_reset()
        self.rst_n = 1
        self.edges(1)
        self.core.end_reset()

    async def cycles(self, count):
        for _ in range(count):
            self.edges(1)
            self.core.check()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        raise AssertionError(f"{what} not reached within {limit} cycles (cycle {self.core.cycle})")

    async def finish(self):
        self.core.stop_traffic()
        await self.wait_for(self.core.idle, 20000, "idle")
        self.core.write_back_all()
        await self.wait_for(self.core.idle, 20000, "idle after write-backs")
        await self.cycles(32)
        self.core.final()
        self.core.check()
        return self.core.summary()


def run(coroutine):
    return asyncio.run(coroutine)


# RANDOM TRAFFIC
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_hot_lines(seed):
    loop = Loop(seed, lines=scenarios.hot_lines(), cpu_rate=0.3)
    stats = run(scenarios.random_traffic(loop, 2500, 0.2, scenarios.hot_lines()))
    assert stats["snoops"] > 20 and stats["grants"] > 20 and stats["reads"] > 20, stats


def test_wide_lines():
    lines = scenarios.wide_lines(300)
    loop = Loop(4, lines=lines, cpu_rate=0.4, interleave=0.3)
    run(scenarios.random_traffic(loop, 2500, 0.3, lines))


def test_crowded_sets():
    lines = scenarios.crowded_lines()
    loop = Loop(7, lines=lines, cpu_rate=0.4)
    stats = run(scenarios.random_traffic(loop, 2500, 0.3, lines))
    assert stats["evictions"] > 5, stats


def test_slow_memory_and_stalls():
    lines = scenarios.hot_lines(3)
    loop = Loop(5, lines=lines, cpu_rate=0.3, latency=120, credit_stall=0.5, send_stall=0.3)
    run(scenarios.random_traffic(loop, 2500, 0.3, lines))


# DIRECTED SCENARIOS
def test_read_behind_write():
    run(scenarios.read_behind_write(Loop(21)))


def test_write_crossing_get_own():
    run(scenarios.write_crossing_get_own(Loop(22)))


def test_zero_mask_write():
    run(scenarios.zero_mask_write(Loop(33)))


def test_stale_messages():
    run(scenarios.stale_messages(Loop(23)))


def test_error_write_lines():
    run(scenarios.error_write_lines(Loop(24)))


def test_full_set():
    run(scenarios.full_set(Loop(30)))


def test_memory_read_errors():
    run(scenarios.memory_read_errors(Loop(29)))


def test_link_down_each_agent():
    lines = scenarios.hot_lines(6)
    run(scenarios.link_down_each_agent(Loop(25, lines=lines, cpu_rate=0.3), lines, cycles_between=300))


def test_link_bring_up():
    run(scenarios.link_bring_up(Loop(32)))


def test_offline_each_agent():
    lines = scenarios.hot_lines(6)
    run(scenarios.offline_each_agent(Loop(31, lines=lines, cpu_rate=0.3), lines, cycles_between=300, hold=60))


def test_reset_mid_traffic():
    lines = scenarios.hot_lines(6)
    run(scenarios.reset_mid_traffic(Loop(26, lines=lines, cpu_rate=0.3), lines, cycles=600))


def test_grant_latency_and_snoop_rate():
    latencies = run(scenarios.grant_latency(Loop(27, credit_stall=0.0, send_stall=0.0)))
    assert max(latencies) <= scenarios.GRANT_LIMIT, latencies
    gaps = run(scenarios.snoop_rate(Loop(28, credit_stall=0.0, send_stall=0.0)))
    assert max(gaps) <= 1, gaps


# PLANTED BUGS IN THE BEHAVIOURAL HOME
@pytest.mark.parametrize("mutant", MUTANTS)
def test_planted_bugs_are_caught(mutant):
    lines = scenarios.hot_lines(4)
    loop = Loop(6, mutant=mutant, lines=lines, cpu_rate=0.3, latency=80)

    async def traffic():
        await loop.start()
        bridge = loop.core.agents[0]
        bridge.lines, bridge.rate = lines, 0.3
        for number in range(3):
            await loop.cycles(800)
            bridge.send_raw_write(0x7000_0000 + 64 * number, bytes(range(64)))
        await loop.finish()

    with pytest.raises(AssertionError):
        run(traffic())
    assert loop.core.all_errors(), f"mutant {mutant} went unnoticed"
