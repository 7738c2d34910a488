import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT

# The design's assertions run in every simulation and fail the run when they fire, so this test
# drives legal traffic that reaches the retry bound checks and checks the ports as usual.
LIMIT_US = 600


# RETRY_MAX LOWERED WHILE TRACKERS RETRY
@cocotb.parametrize(retry=[0, 1, 2])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def retry_max_lowered_during_steals(dut, retry):
    """RETRY_MAX 8; CPUs steal eight lines owned behind a held head, then RETRY_MAX is written lower."""
    env = X1Env(dut, seed=730 + retry, backpressure=0, gaps=0)
    await env.start()
    await env.reg_write(bm.REG_RETRY_MAX, 8)
    flits = FlitLog(env.fabric)
    cpus = [env.add_cpu(agent) for agent in (2, 3, 4)]
    head = 0x63_0000
    lines = [0x63_1000 + 0x40 * number for number in range(8)]
    env.shared_lines = set(lines)
    env.home.delay_next(OP_GRANT, head, 1500)
    handles = [env.write(awid=6, addr=head, length=2)]
    handles += [env.write(awid=6, addr=line, length=2) for line in lines]
    await env.fabric.wait_for(lambda: all(env.home.owner(line) == 0 for line in lines), 2000,
                              "the eight lines owned behind the head")

    # Each store of another CPU takes the line away from the bridge once
    for steal in range(6):
        for number, line in enumerate(lines):
            cpus[(steal + number) % 3].write(line + 8 * (number % 4), env.random_bytes(8))
        await ClockCycles(dut.clk, 150)
    grants = {line: len(flits.messages("rsp", OP_GRANT, line)) for line in lines}
    await env.reg_write(bm.REG_RETRY_MAX, retry)
    dut._log.info("grants per stolen line before RETRY_MAX %d: %s", retry, list(grants.values()))
    if max(grants.values()) <= retry + 1:
        env.error(f"scenario not reached: at most {max(grants.values())} grants per line before RETRY_MAX {retry}")
    for handle in handles:
        await handle.wait()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    env.check_memory()
    await env.finish()
