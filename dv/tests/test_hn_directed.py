import cocotb

from dv.env import hn_scenarios as scenarios
from dv.env.hn_env import HnEnv

LIMIT_US = 2000


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_behind_write(dut):
    """A read right behind a write-back or a masked bridge write gets the written bytes."""
    await scenarios.read_behind_write(HnEnv(dut, seed=21))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_crossing_get_ownership(dut):
    """A CPU's write-back crosses the bridge's get-ownership of the line, at offsets of -2 to 2 cycles."""
    seen = await scenarios.write_crossing_get_own(HnEnv(dut, seed=22))
    dut._log.info("PENDING answers: %s", seen)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def stale_write_line_and_release(dut):
    """Write-lines and releases from an agent that does not own the line change nothing."""
    await scenarios.stale_messages(HnEnv(dut, seed=23))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def h10_and_h11(dut):
    """A write-line with bad data parity, the refusal of its domain, and the refusal's end at link-down."""
    await scenarios.error_write_lines(HnEnv(dut, seed=24))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_line_with_empty_mask(dut):
    """An empty write-line from the owner ends ownership, writes nothing and is acknowledged OK."""
    await scenarios.zero_mask_write(HnEnv(dut, seed=26))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_read_errors(dut):
    """RRESP errors and a bad R data parity reach the reader as the memory sent them."""
    await scenarios.memory_read_errors(HnEnv(dut, seed=25))
