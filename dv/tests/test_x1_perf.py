import cocotb

from dv.env.env import DATA_BYTES, X1Env

LINES = 1200
TARGET = 0.90


@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_write_throughput(dut):
    env = X1Env(dut, seed=71, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()

    # One ID, per-ID mode, unshared full lines
    for number in range(LINES):
        env.write(awid=0, addr=0x100_0000 + 64 * number, length=2)
    await env.wait_all(timeout_cycles=40000)

    cycles = env.w_last_cycle - env.w_first_cycle + 1
    rate = LINES * 64 / cycles / DATA_BYTES
    dut._log.info("W throughput %.3f of %d bytes per cycle (%d lines in %d cycles), target %.2f",
                  rate, DATA_BYTES, LINES, cycles, TARGET)
    if rate < TARGET:
        env.error(f"W throughput {rate:.3f} of {DATA_BYTES} bytes per cycle is below {TARGET:.2f}")
    await env.finish()
