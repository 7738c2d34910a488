import cocotb

from dv.env.env_x4 import X4Env
from dv.tests.flush_common import lines_after_loss_scenario, long_loss_scenario

LIMIT_US = 400
# Seeds whose runs reach the fault at the link loss
LONG_LOSS_SEEDS = [1, 7, 9]


# A LONG LINK LOSS WITH RELEASES WAITING FOR CREDITS
@cocotb.parametrize(seed=LONG_LOSS_SEEDS)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_completes_while_link_is_down(dut, seed):
    """Random writes and reads on four IDs over the ports; release credits stop, then the acknowledge falls for 5,000 cycles."""
    env = X4Env(dut, seed=840 + seed, backpressure=0.3, gaps=0.3)
    await env.start()
    await long_loss_scenario(env, 840 + seed)


# LINES AND READ PIECES THAT REACH THE ENGINES JUST AFTER THE LOSS
@cocotb.parametrize(k=list(range(0, 16)))
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def lines_after_loss_end_without_request(dut, k):
    """W data of one to three one-line writes and a one-line read on port 0 arrive at T; the acknowledge falls at T + k."""
    env = X4Env(dut, seed=860 + k, backpressure=0, gaps=0)
    await env.start()
    await lines_after_loss_scenario(env, k)
