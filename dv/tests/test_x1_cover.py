import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.model import bridge as bm
from dv.model.flit import OP_RD_DATA

FC_DATO_HDR_PAR = 13
FC_TO_WACK = 20
FC_TO_RDATA = 21

LIMIT_US = 400


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_during_a_flush_is_rejected(dut):
    # A slow home keeps the flush open while grants of the get-ownerships are on their way.
    env = X1Env(dut, seed=71, round_trip=400)
    await env.start()
    for index in range(8):
        env.write(awid=index % 4, addr=0x20_0000 + 0x40 * index, length=2)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] >= 4, 2000, "get-ownerships")

    await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(0, bm.DMODE_RELAXED)
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    state = await env.reg_read(bm.REG_STATE)
    active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
    if state & 3 != bm.STATE_FLUSH:
        env.error(f"STATE {state:#x} right after CMD.flush, expected the flush to be running")
    if (state >> 4) & 7 != bm.APPLY_REJECTED or active != bm.DMODE_PER_ID:
        env.error(f"apply during a flush: STATE {state:#x}, active DMODE {active}")

    # The rejected apply changed nothing and left the port marked for the next one
    await env.wait_state(bm.STATE_SAFE)
    await env.wait_all()
    env.check_memory()
    await env.check_failed_domains()
    await env.resume()
    await env.apply()
    for index in range(4):
        env.write(awid=index, addr=0x21_0000 + 0x40 * index, length=2)
    await ClockCycles(dut.clk, 10)
    await env.finish()


async def fatal_fault_then_reset(env, code, what, limit=3000):
    """Waits for a fault of code, checks its status bit and the fatal pin, then resets the bridge."""
    armed = env.fabric.now()
    await env.fabric.wait_for(lambda: any(cycle >= armed and seen == code
                                          for cycle, seen in env.fault_events), limit, what)
    status = await env.reg_read(bm.REG_FAULT_STATUS)
    if not (status >> code) & 1:
        env.error(f"FAULT_STATUS {status:#x} lacks fault {code}")
    if int(env.dut.fault_fatal_o.value) != 1:
        env.error(f"fault_fatal_o low after fatal fault {code}")
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.write(awid=2, addr=0x20_0000, length=2)
    env.read(arid=2, addr=0x20_1000, length=2)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_ack_timeout(dut):
    # The home holds the only write-ack back until a second one, which never comes.
    env = X1Env(dut, seed=72, backpressure=0, gaps=0)
    env.allowed_faults = {FC_TO_WACK}
    await env.start()
    await env.reg_write(bm.REG_TICK_DIV, 16)
    await env.reg_write(bm.REG_TIMEOUT, 16)
    env.home.swap_next_acks()
    handle = env.write(awid=1, addr=0x48_0000, length=2)
    handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await fatal_fault_then_reset(env, FC_TO_WACK, "a write-ack timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_data_timeout(dut):
    env = X1Env(dut, seed=73, backpressure=0, gaps=0)
    env.allowed_faults = {FC_TO_RDATA}
    await env.start()
    await env.reg_write(bm.REG_TICK_DIV, 16)
    await env.reg_write(bm.REG_TIMEOUT, 16)
    env.home.delay_next(OP_RD_DATA, 0x49_0000, 5000)
    handle = env.read(arid=1, addr=0x49_0000, length=2)
    handle.allowed_resp = {bm.OKAY, bm.SLVERR}
    handle.check_data = False
    await fatal_fault_then_reset(env, FC_TO_RDATA, "a read data timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dat_out_header_flip(dut):
    # Bit 290 of a DAT out transfer is header bit 2, after 256 data and 32 data parity bits
    env = X1Env(dut, seed=74, backpressure=0, gaps=0)
    env.allowed_faults = {FC_DATO_HDR_PAR}
    env.fabric.expect_bad_parity("dato", 2)
    await env.start()
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (290 << 8) | 7)
    handle = env.write(awid=1, addr=0x4A_0000, length=2)
    handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await fatal_fault_then_reset(env, FC_DATO_HDR_PAR, "a DAT out header parity fault")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_with_a_snoop_unanswered(dut):
    env = X1Env(dut, seed=75)
    await env.start()
    rng = random.Random(75)
    cpus = [env.add_cpu(agent) for agent in (1, 2)]
    shared = [0x4B_0000 + 64 * line for line in range(4)]
    for _ in range(30):
        rng.choice(cpus).write(rng.choice(shared) + 32, env.random_bytes(32))
    for _ in range(30):
        env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=1)

    # Reset in the cycle a snoop reaches the bridge, before its response can leave
    await env.fabric.wait_for(lambda: env.corners.snoops > 0, 20000, "a snoop to the bridge")
    await env.reset()
    for _ in range(20):
        env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=1)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.finish()
