import cocotb

from dv.env.env_x4 import X4Env
from dv.tests.flush_common import NEVER, b_order_scenario, credit_options, waiting_line_scenario

LIMIT_US = 400


# A LINE WAITING BEHIND A PARKED TRACKER
@cocotb.parametrize(case=[(0, NEVER), (300, NEVER), (150, 2500)])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def waiting_line_dropped_at_forced_end(dut, case):
    """IDs 0 and 1 of port 0 write one line; the first get-ownership is not answered before the flush limit."""
    limit, grant_delay = case
    env = X4Env(dut, seed=801 + limit, backpressure=0, gaps=0)
    await env.start()
    await waiting_line_scenario(env, limit, grant_delay)


# A B AHEAD OF ITS WRITE-LINE AT A FORCED END
@cocotb.parametrize(form=["rel", "dato"], limit=[1, 77], back=[0, 200])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def b_waits_for_write_line_at_forced_end(dut, form, limit, back):
    """24 one-line writes on two IDs of each port; release or DAT out credits run dry before CMD.flush."""
    env = X4Env(dut, seed=811 + limit + back, backpressure=0, gaps=0, home_options=credit_options(form))
    await env.start()
    await b_order_scenario(env, form, limit, back)
