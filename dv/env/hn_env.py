import logging
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.hn_core import HnCore, input_names

CLK_NS = 2
LINK_UP_LIMIT = 1400  # cycles from reset release to every acknowledge high
DRAIN_LIMIT = 60000
SETTLE = 32  # idle cycles before the end-of-test checks, for the last credit returns


def _quiet_filter(record):
    return record.levelno >= logging.WARNING


class HnEnv:
    """Binds an HnCore to the ports of tb_hn and runs it once per clock cycle."""

    def __init__(self, dut, seed=1, **options):
        self.dut = dut
        self.clk = dut.clk
        self.core = HnCore(seed=seed, **options)
        self.log = dut._log
        if os.environ.get("CKB_TB_QUIET"):
            self.log.addFilter(_quiet_filter)
        self.handles = {}
        self.inputs = {name: getattr(dut, name) for name in input_names()}
        self.driven = {}
        self.task = None

    # SHORTCUTS
    @property
    def cycle(self):
        return self.core.cycle

    @property
    def model(self):
        return self.core.model

    @property
    def memory(self):
        return self.core.memory

    @property
    def ports(self):
        return self.core.ports

    @property
    def agents(self):
        return self.core.agents

    @property
    def bridge(self):
        return self.core.agents[0]

    def cpu(self, index):
        return self.core.agents[index]

    def check(self):
        self.core.check()

    # CONTROL
    async def start(self, wait_links=True):
        cocotb.start_soon(Clock(self.clk, CLK_NS, unit="ns").start())
        for handle in self.inputs.values():
            handle.value = 0
        self.dut.rst_n.value = 0
        self.core.begin_reset()
        await ClockCycles(self.clk, 2)
        self.task = cocotb.start_soon(self._run())
        await ClockCycles(self.clk, 4)
        await self._release()
        if wait_links:
            await self.wait_links()

    async def _release(self):
        self.dut.rst_n.value = 1
        await RisingEdge(self.clk)
        self.core.end_reset()

    async def reset_home(self, cycles=4):
        """Reset of the home alone: every agent loses its link."""
        self.core.begin_reset()
        self.dut.rst_n.value = 0
        await ClockCycles(self.clk, cycles)
        self.core.home_reset()
        await self._release()

    async def wait_links(self, limit=LINK_UP_LIMIT, agents=None):
        agents = range(len(self.ports)) if agents is None else agents
        await self.wait_for(lambda: all(self.ports[a].up for a in agents), limit, "links up")

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.clk)
            self.check()
        raise AssertionError(f"{what} not reached within {limit} cycles (cycle {self.cycle})")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clk)
            self.check()

    async def drain(self, limit=DRAIN_LIMIT):
        self.core.stop_traffic()
        await self.wait_for(self.core.idle, limit, "every agent and the memory idle")
        await self.cycles(SETTLE)

    async def finish(self):
        """Drains, gives up every cached line, drains again and runs the end-of-test checks."""
        await self.drain()
        self.core.write_back_all()
        await self.drain()
        self.core.final()
        self.check()
        stats = self.core.summary()
        self.log.info("summary: %s", stats)
        return stats

    # CYCLE LOOP
    async def _run(self):
        dut = self.dut

        def read(name):
            handle = self.handles.get(name)
            if handle is None:
                handle = self.handles[name] = getattr(dut, name)
            try:
                return int(handle.value)
            except ValueError:
                return None

        while True:
            await RisingEdge(self.clk)
            drive = self.core.step(read)
            for name, value in drive.items():
                if self.driven.get(name) != value:
                    self.inputs[name].value = value
                    self.driven[name] = value
