import cocotb

from dv.env.env import DATA_BYTES, X1Env
from perf_budget import WINDOW_SKIP, Budget, rates

LINES = 1200
TARGET = 0.90


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_write_throughput(dut):
    env = X1Env(dut, seed=71, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    budget = Budget(dut, dut.u_dut.u_core.u_wr, env.fabric.now)
    cocotb.start_soon(budget.run())
    await env.start()

    # One ID, per-ID mode, unshared full lines
    handles = [env.write(awid=0, addr=0x100_0000 + 64 * number, length=2) for number in range(LINES)]
    await env.wait_all(timeout_cycles=40000)

    cycles = env.w_last_cycle - env.w_first_cycle + 1
    whole = LINES * 64 / cycles / DATA_BYTES
    ends = [handle.w_done_cycle for handle in handles]
    rate, lines, span = rates(ends)
    dut._log.info("W throughput first to last %.3f of %d bytes per cycle (%d lines in %d cycles)",
                  whole, DATA_BYTES, LINES, cycles)
    dut._log.info("W throughput sustained %.3f of %d bytes per cycle (%d lines in %d cycles after "
                  "the first %d), target %.2f", rate, DATA_BYTES, lines, span, WINDOW_SKIP, TARGET)
    budget.report(dut._log, sorted(ends)[WINDOW_SKIP - 1])
    if rate < TARGET:
        env.error(f"sustained W throughput {rate:.3f} of {DATA_BYTES} bytes per cycle is below "
                  f"{TARGET:.2f}")
    await env.finish()
