import cocotb

from dv.env import hn_scenarios as scenarios
from dv.env.hn_env import HnEnv

LIMIT_US = 1000


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_without_snoop(dut):
    """Get-ownership needing no snoop: grant on the RSP pins at most 12 cycles after the request."""
    latencies = await scenarios.grant_latency(HnEnv(dut, seed=61, credit_stall=0.0, send_stall=0.0))
    dut._log.info("grant latencies in cycles: %s", latencies)
    assert max(latencies) <= scenarios.GRANT_LIMIT, \
        f"grant took {max(latencies)} cycles, more than {scenarios.GRANT_LIMIT}: {latencies}"


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_every_other_agent(dut):
    """Get-ownership of a line shared by the three CPUs: one SNP flit per cycle."""
    gaps = await scenarios.snoop_rate(HnEnv(dut, seed=62, credit_stall=0.0, send_stall=0.0))
    dut._log.info("largest gap between the SNP flits of each transaction: %s", gaps)
    assert max(gaps) <= 1, f"SNP flits of one transaction left {max(gaps)} cycles apart: {gaps}"
