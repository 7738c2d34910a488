import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env, random_burst, random_strobes
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT
from window_common import WINDOW_CHANGE_LIMIT, WRITES_IN_FLIGHT, timed_apply, writes_in_flight

LIMIT_US = 400
GRANT_HOLD = 150  # extra cycles on each grant, so that every get-ownership is out before the first


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def register_reset_values(dut):
    env = X1Env(dut, seed=31)
    await env.start()
    expected = {
        bm.REG_ID: (bm.ID_MAGIC << 16) | (1 << 8) | bm.ID_VERSION,
        bm.REG_RETRY_MAX: 4,
        bm.REG_FLUSH_LIMIT: 1024,
        bm.REG_TIMEOUT: 64,
        bm.REG_TICK_DIV: 256,
        bm.REG_FAULT_STATUS: 0,
        bm.REG_FAULT_PROMOTE: 0,
        bm.REG_DOM_FAILED_LO: 0,
        bm.REG_DOM_FAILED_HI: 0,
        bm.port_reg(0, bm.REG_PORT_DMODE, active=True): bm.DMODE_PER_ID,
        bm.window_reg(0, 0, bm.REG_PORT_WIN_CFG, active=True): 1 | (40 << 8),
        bm.window_reg(0, 0, bm.REG_PORT_WIN_BASE, active=True): 0,
        bm.window_reg(0, 0, bm.REG_PORT_WIN_TARGET, active=True): 0,
        bm.window_reg(0, 1, bm.REG_PORT_WIN_CFG, active=True): 0,
    }
    for addr, value in expected.items():
        seen = await env.reg_read(addr)
        if seen != value:
            env.error(f"register {addr:#05x} reads {seen:#010x} after reset, expected {value:#010x}")
    state = await env.reg_read(bm.REG_STATE)
    if state & 3 != bm.STATE_RUN or not (state >> 2) & 1:
        env.error(f"STATE {state:#x} after reset, expected run with the link up")

    # An unmapped offset and a write to a read-only register end with PSLVERR
    await env.reg_read(0x0FC, error=True)
    await env.reg_write(bm.REG_ID, 0, error=True)
    await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE, active=True), 1, error=True)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_status_follows_the_command(dut):
    env = X1Env(dut, seed=35)
    await env.start()
    for mode in (bm.DMODE_PER_PORT, bm.DMODE_RELAXED):
        await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), mode)
        env.model.set_dmode(0, mode)
        await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
        state = await env.reg_read(bm.REG_STATE)
        active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
        status = (state >> 4) & 7
        if status != bm.APPLY_BUSY and not (status == bm.APPLY_DONE and active == mode):
            env.error(f"first STATE read after CMD.apply shows apply status {status} with the "
                      f"active DMODE still {active}")
        await env.apply()
    await env.finish()


async def ordered_traffic(env, rng, base, count=48, ids=8):
    for _ in range(count):
        awid = rng.randrange(ids)
        shape = random_burst(rng, base, 0x4000, bursts=(bm.INCR,), max_length=6)
        env.write(awid=awid, strobes=random_strobes(rng, shape["length"], zero_probability=0.05),
                  **shape)
    await env.wait_all()
    env.check_memory()


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def domain_modes(dut):
    env = X1Env(dut, seed=32)
    await env.start()
    rng = random.Random(32)
    base = 0x10_0000
    for mode in (bm.DMODE_PER_PORT, bm.DMODE_RELAXED, bm.DMODE_PER_ID):
        await env.set_dmode(mode)
        active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
        if active != mode:
            env.error(f"active DMODE reads {active} after applying {mode}")
        await ordered_traffic(env, rng, base)
        base += 0x10_0000
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_translation(dut):
    env = X1Env(dut, seed=33)
    await env.start()

    # Window 0 keeps the low 1 MiB, window 1 moves 64 KiB at 1 MiB to 48 MiB
    await env.set_window(1, bm.Window(en=True, size_log2=16, base=0x100, target=0x3000), apply=False)
    await env.set_window(0, bm.Window(en=True, size_log2=20, base=0, target=0))
    for index in (0, 1):
        for offset, field in ((bm.REG_PORT_WIN_BASE, "base"), (bm.REG_PORT_WIN_TARGET, "target"),
                              (bm.REG_PORT_WIN_CFG, "cfg")):
            seen = await env.reg_read(bm.window_reg(0, index, offset, active=True))
            wanted = dict(zip(("base", "target", "cfg"), env.model.active[0].windows[index].registers()))
            if seen != wanted[field]:
                env.error(f"active window {index} {field} reads {seen:#x}, expected {wanted[field]:#x}")

    rng = random.Random(33)
    for number in range(12):
        env.write(awid=number % 3, addr=0x10_0000 + 0x140 * number, length=3)
        env.write(awid=3, addr=0x8_0000 + 0x100 * number, length=2)
    await env.wait_all()
    env.check_memory()
    for number in range(12):
        env.read(arid=4, addr=0x10_0000 + 0x140 * number, length=3)
    for _ in range(8):
        env.read(arid=5, **random_burst(rng, 0x10_0000, 0x1_0000))

    # A window of the full space at a higher index loses to the lower ones
    await env.wait_all()
    await env.set_window(2, bm.Window(en=True, size_log2=40, base=0, target=0x5000))
    env.write(awid=6, addr=0x10_0400, length=2)
    env.write(awid=6, addr=0x40_0000, length=2)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_miss(dut):
    env = X1Env(dut, seed=34)
    await env.start()
    await env.set_window(0, bm.Window(en=True, size_log2=20, base=0, target=0))

    miss = env.write(awid=5, addr=0x20_0000, length=4)
    env.read(arid=5, addr=0x20_0040, length=4)
    env.read(arid=6, addr=0x30_0010, length=3, size=3)
    assert miss.expect.resp == {bm.DECERR}

    # The miss fails ID 5's domain until software clears it; other IDs go on
    # A read that misses keeps its place among the reads of its ID
    env.read(arid=7, addr=0x1000, length=3)
    env.read(arid=7, addr=0x20_1000, length=3)
    env.read(arid=7, addr=0x2000, length=3)

    failed = env.write(awid=5, addr=0x1000, length=2)
    env.write(awid=6, addr=0x2000, length=2)
    assert failed.expect.resp == {bm.SLVERR}
    await env.wait_all()
    failed_low = await env.reg_read(bm.REG_DOM_FAILED_LO)
    if failed_low != 1 << 5:
        env.error(f"DOM_FAILED_LO reads {failed_low:#x}, expected bit 5")
    await env.clear_failed_domains([5])
    env.write(awid=5, addr=0x3000, length=2)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_change_with_writes_in_flight(dut):
    env = X1Env(dut, seed=36, backpressure=0.2, home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    rng = random.Random(36)
    await env.set_window(1, bm.Window(en=True, size_log2=16, base=0x800, target=0x900), apply=False)

    # 48 one-line writes, each grant held back long enough for all 48 get-ownerships to go out
    lines = set()
    for number in range(WRITES_IN_FLIGHT):
        line = 0x10_0000 + 64 * number
        lines.add(line)
        env.home.delay_next(OP_GRANT, line, GRANT_HOLD)
        env.write(awid=rng.randrange(8), addr=line, length=2)

    def in_flight():
        return writes_in_flight(flits, lines, int(dut.aw_count.value), len(env.b_cycles))

    await env.fabric.wait_for(lambda: min(in_flight()) >= WRITES_IN_FLIGHT, 1000,
                              "48 writes in flight")
    took, loaded = await timed_apply(env, in_flight)
    dut._log.info("window change with %d get-ownerships and %d AWs without B outstanding at "
                  "CMD.apply took %d cycles (limit %d)", *loaded, took, WINDOW_CHANGE_LIMIT)
    if took > WINDOW_CHANGE_LIMIT:
        env.error(f"window change took {took} cycles, the limit is {WINDOW_CHANGE_LIMIT}")
    env.write(awid=1, addr=0x80_0040, length=2)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_under_traffic_and_resume(dut):
    env = X1Env(dut, seed=37)
    await env.start()
    rng = random.Random(37)
    for _ in range(60):
        if rng.random() < 0.6:
            awid = rng.randrange(8)
            shape = random_burst(rng, 0x20_0000 + 0x2000 * awid, 0x2000, bursts=(bm.INCR,))
            env.write(awid=awid, **shape)
        else:
            env.read(arid=rng.randrange(8), **random_burst(rng, 0x30_0000, 0x4000))
    await ClockCycles(dut.clk, 120)
    took = await env.flush()
    dut._log.info("flush under traffic reached the safe state in %d cycles (limit 4000)", took)
    if took > 4000:
        env.error(f"flush took {took} cycles, the limit is 4,000")

    # An apply in the safe state is rejected and keeps the port marked for the next one
    await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), bm.DMODE_PER_PORT)
    env.model.set_dmode(0, bm.DMODE_PER_PORT)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    state = await env.reg_read(bm.REG_STATE)
    active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
    if (state >> 4) & 7 != bm.APPLY_REJECTED or active != bm.DMODE_PER_ID:
        env.error(f"apply in the safe state: STATE {state:#x}, active DMODE {active}")

    # The AXI side ends at the master's pace; new requests are refused without fabric traffic
    await env.wait_all()
    refused = env.write(awid=3, addr=0x40_0000, length=2)
    env.read(arid=3, addr=0x40_0000, length=2)
    assert refused.expect.resp == {bm.SLVERR}
    await env.wait_all()
    env.check_memory()
    await env.check_failed_domains()
    await env.resume()
    await env.apply()
    env.write(awid=3, addr=0x40_1000, length=2)
    env.read(arid=4, addr=0x40_2000, length=2)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_and_flush_in_one_write(dut):
    env = X1Env(dut, seed=38)
    await env.start()
    await env.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(0, bm.DMODE_RELAXED)

    # The flush wins and the apply is rejected; the port stays marked for the next apply
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY | bm.CMD_FLUSH)
    env.model.enter_flush()
    state = await env.wait_state(bm.STATE_SAFE)
    active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True))
    if (state >> 4) & 7 != bm.APPLY_REJECTED or active != bm.DMODE_PER_ID:
        env.error(f"apply with a flush in one write: STATE {state:#x}, active DMODE {active}")
    await env.resume()
    await env.apply()
    env.write(awid=2, addr=0x10_0000, length=2)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def small_qos_caps(dut):
    env = X1Env(dut, seed=39)
    await env.start()
    rng = random.Random(39)

    # Weight 1, two write and two read trackers, three write and two read burst slots
    qos = 1 | (2 << 4) | (2 << 10) | (3 << 16) | (2 << 24)
    await env.reg_write(bm.port_reg(0, bm.REG_PORT_QOS), qos)
    env.model.shadow_written[0] = True
    await env.apply()
    active = await env.reg_read(bm.port_reg(0, bm.REG_PORT_QOS, active=True))
    if active != qos:
        env.error(f"active QOS reads {active:#x} after applying {qos:#x}")
    for _ in range(60):
        if rng.random() < 0.6:
            awid = rng.randrange(8)
            shape = random_burst(rng, 0x20_0000 + 0x2000 * awid, 0x2000, max_length=8)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
        else:
            env.read(arid=rng.randrange(8), **random_burst(rng, 0x40_0000, 0x4000, max_length=8))
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_miss_behind_queued_bursts(dut):
    env = X1Env(dut, seed=40, backpressure=0, gaps=0)
    await env.start()
    await env.set_window(0, bm.Window(en=True, size_log2=24, base=0, target=0))

    # The miss must still be reported within 16 cycles of its own handshake
    for number in range(8):
        env.write(awid=number, addr=0x10_0000 + 0x200 * number, length=8)
    env.write(awid=20, addr=0x400_0000, length=2)
    await env.wait_all()
    for number in range(8):
        env.read(arid=number, addr=0x20_0000 + 0x200 * number, length=8)
    env.read(arid=20, addr=0x400_0000, length=2)
    await env.finish()
