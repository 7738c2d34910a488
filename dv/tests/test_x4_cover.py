import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT, OP_RD_DATA, OP_WR_ACK

LIMIT_US = 600


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpus_contend_for_lines_of_every_port(dut):
    env = X4Env(dut, seed=121, backpressure=0.3)
    await env.start()
    rng = random.Random(121)
    cpus = [env.add_cpu(agent) for agent in (4, 5)]
    shared = [0x30_0000 + 64 * line for line in range(8)]

    # CPUs write bytes 48..63 and the ports write bytes 0..15 of the same lines
    for _ in range(40):
        cpu = rng.choice(cpus)
        cpu.write(rng.choice(shared) + 48, env.random_bytes(16))
        if rng.random() < 0.3:
            cpu.writeback(rng.choice(shared))
    for _ in range(64):
        env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=1, port=rng.randrange(PORTS))
        if rng.random() < 0.2:
            await ClockCycles(dut.clk, rng.randrange(40))
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def home_error_status_on_two_ports(dut):
    env = X4Env(dut, seed=122, backpressure=0, gaps=0)
    await env.start()

    # Grant with error: the burst fails and its domain is marked failed
    line = 0x44_0000
    env.home.fail_next(OP_GRANT, line)
    handle = env.write(awid=11, addr=line, length=4, port=1)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    env.expect_fault(bm.FC_GRANT_ERR)
    await handle.wait()
    await env.clear_failed_domains([handle.expect.domain])

    # Write-ack with error: the domain is not failed, but the home refuses its later lines (H11)
    line = 0x44_1000
    env.home.fail_next(OP_WR_ACK, line)
    handle = env.write(awid=12, addr=line, length=4, port=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    env.expect_fault(bm.FC_WACK_ERR)
    await handle.wait()
    later = env.write(awid=12, addr=line + 0x40, length=4, port=2)
    later.expect.resp = {bm.SLVERR}
    later.expect.lines = []
    await later.wait()
    statuses = [record.status for record in env.home.log if record.line == line + 0x40]
    if statuses != ["refused"]:
        env.error(f"the write-line behind the write-ack error was {statuses} at the home, refused expected")

    # Read data with error: RRESP SLVERR on that piece
    line = 0x44_2000
    env.home.fail_next(OP_RD_DATA, line)
    read = env.read(arid=13, addr=line, length=4, port=3)
    read.allowed_resp = {bm.SLVERR}
    read.check_data = False
    await read.wait()
    if set(read.rresp) != {bm.SLVERR}:
        env.error(f"read data with err answered {read.rresp}, SLVERR expected")

    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fabric_link_drop_with_every_port_busy(dut):
    env = X4Env(dut, seed=123, backpressure=0, gaps=0)
    await env.start()
    handles = [env.write(awid=number % 4, addr=0x45_0000 + 0x40 * number, length=4,
                         port=number % PORTS) for number in range(48)]
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] > 20, 5000, "traffic on REQ")
    env.fabric.link_reset()
    env.expect_fault(24)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    for handle in handles:
        await handle.wait()
    await env.fabric.link_up(timeout_cycles=5000)
    await ClockCycles(dut.clk, 200)
    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"bridge owns {len(owned)} lines after the link came back")
    await env.finish(check_status=False)
