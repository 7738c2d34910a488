import cocotb

from dv.env.env import DATA_BYTES, X1Env
from perf_budget import (
    CREDIT_LOOP,
    CREDIT_LOOP_SEEN,
    LEAST_CREDIT_FLOOR,
    ROUND_TRIP_SEEN,
    WINDOW_SKIP,
    check_pins,
    least_credits,
    rates,
    start_budget,
)

LINES = 1200
TARGET = 0.90
ROUND_TRIP_BOUND = 93  # the home's round trip at the pins that the write rate allows


async def measure(dut, env, budget, floor, round_trip=None):
    # One ID, per-ID mode, unshared full lines
    handles = [env.write(awid=0, addr=0x100_0000 + 64 * number, length=2) for number in range(LINES)]
    await env.wait_all(timeout_cycles=40000)

    cycles = env.w_last_cycle - env.w_first_cycle + 1
    whole = LINES * 64 / cycles / DATA_BYTES
    ends = [handle.w_done_cycle for handle in handles]
    rate, lines, span = rates(ends)
    start = sorted(ends)[WINDOW_SKIP - 1]
    dut._log.info("W throughput first to last %.3f of %d bytes per cycle (%d lines in %d cycles)",
                  whole, DATA_BYTES, LINES, cycles)
    limit = f"target {TARGET:.2f}" if floor == TARGET else f"floor {floor:.2f}"
    dut._log.info("W throughput sustained %.3f of %d bytes per cycle (%d lines in %d cycles after "
                  "the first %d), %s", rate, DATA_BYTES, lines, span, WINDOW_SKIP, limit)
    budget.report(dut._log, start)
    if round_trip is not None:
        check_pins(env, budget, start, round_trip, CREDIT_LOOP)
    if rate < floor:
        env.error(f"sustained W throughput {rate:.3f} of {DATA_BYTES} bytes per cycle is below "
                  f"{floor:.2f}")
    await env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_write_throughput(dut):
    env = X1Env(dut, seed=71, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, TARGET)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_write_throughput_at_round_trip_bound(dut):
    env = X1Env(dut, seed=74, round_trip=ROUND_TRIP_BOUND - ROUND_TRIP_SEEN,
                credit_loop=CREDIT_LOOP - CREDIT_LOOP_SEEN, backpressure=0, gaps=0)
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, TARGET, ROUND_TRIP_BOUND)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_write_throughput_at_least_credits(dut):
    env = X1Env(dut, seed=75, round_trip=60, credit_loop=CREDIT_LOOP - CREDIT_LOOP_SEEN,
                backpressure=0, gaps=0, home_options=least_credits(CREDIT_LOOP))
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, LEAST_CREDIT_FLOOR, 60 + ROUND_TRIP_SEEN)
