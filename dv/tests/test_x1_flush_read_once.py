import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.model import bridge as bm
from dv.tests.flush_common import FORCED_END_FAULTS

# The design's assertions run in every simulation and fail the run when they fire, so this test
# drives legal traffic that reaches the read-once handshake checks and checks the ports as usual.
LIMIT_US = 600


# READ-ONCE REQUESTS QUEUED AT A FORCED END
@cocotb.parametrize(credits=[2, 32])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_limit_zero_with_requests_queued(dut, credits):
    """Twelve rounds: 12 reads and 12 writes queued on REQ, CMD.flush with FLUSH_LIMIT 0 after 10 to 120 cycles."""
    env = X1Env(dut, seed=720 + credits, round_trip=100, backpressure=0, gaps=0,
                home_options=dict(jitter=300, req_credits=credits))
    await env.start()
    rng = random.Random(720 + credits)
    for round_number in range(12):
        await env.reg_write(bm.REG_FLUSH_LIMIT, 0)
        base = 0x62_0000 + 0x1000 * round_number
        for number in range(12):
            env.write(awid=number, addr=base + 0x40 * number, length=2)
            env.read(arid=number, addr=base + 0x800 + 0x40 * number, length=2)
        wait = rng.randint(10, 120)
        await ClockCycles(dut.clk, wait)
        took = await env.flush()
        env.allowed_faults.update(FORCED_END_FAULTS)
        env.checkers.strict_seq = False
        await env.wait_all(timeout_cycles=6000)
        await env.fabric.link_up(timeout_cycles=3000)
        await ClockCycles(dut.clk, 50)
        dut._log.info("round %d: %d acquire credits, CMD.flush %d cycles after the requests, SAFE after %d",
                      round_number, credits, wait, took)
        await env.reset()
        env.status_base = len(env.expected_faults)
        env.fatal_expected = False
    env.write(awid=1, addr=0x6F_0000, length=2)
    env.read(arid=1, addr=0x6F_0040, length=2)
    await env.wait_all()
    await env.finish(check_status=False)
