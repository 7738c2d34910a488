import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.env import WriteHandle, X1Env, random_burst
from dv.model import bridge as bm

LIMIT_US = 500
MERGE_VALID_BIT = 20  # top bit of the write engine's merge event


# HELPERS
def write_with_wlast(env, awid, addr, length, wlast_beat, size=5, burst=bm.INCR):
    """A write whose WLAST sits on beat wlast_beat alone (length or more: on no beat)."""
    wdata = env.make_wdata(addr, length, size, burst)
    expect = env.model.write(0, awid, addr, length, size, burst, wdata, wlast_beat=wlast_beat)
    handle = WriteHandle(expect, env.w_queued, env.w_queued + length - 1)
    handle.held = []
    aw = env.aw_source._transaction_obj()
    aw.awid = awid
    aw.awaddr = addr
    aw.awlen = length - 1
    aw.awsize = size
    aw.awburst = burst
    env.aw_source.send_nowait(aw)
    for index, (value, strobe) in enumerate(wdata):
        w = env.w_source._transaction_obj()
        w.wdata = value
        w.wstrb = strobe
        w.wlast = int(index == wlast_beat)
        env.w_source.send_nowait(w)
    env.aw_queued += 1
    env.w_queued += length
    env.aw_order.append(handle)
    env.w_bursts.append(handle)
    env.b_expect[awid].append(handle)
    env.writes.append(handle)
    return handle


def background_traffic(env, rng, ids, bursts):
    for number in range(bursts):
        awid = ids[number % len(ids)]
        shape = random_burst(rng, 0x40_0000 + 0x1_0000 * awid, 0x8000)
        env.write(awid=awid, **shape)
        if number % 3 == 0:
            env.read(arid=awid, **random_burst(rng, 0x50_0000 + 0x1_0000 * awid, 0x8000))


async def count_merges(env, counter):
    merge = env.dut.u_dut.u_core.obs_merge
    while True:
        await RisingEdge(env.dut.clk)
        if not env.in_reset and (int(merge.value) >> MERGE_VALID_BIT) & 1:
            counter[0] += 1


async def check_first_fault(env, code, index):
    value = await env.reg_read(bm.REG_FAULT_FIRST)
    seen = (value & 0x1F, (value >> 8) & 0xFF, value >> 31)
    if seen != (code, index, 1):
        env.error(f"FAULT_FIRST {value:#010x}, expected code {code} index {index}")


async def wlast_in_traffic(dut, seed, wlast_beat, length):
    env = X1Env(dut, seed=seed)
    await env.start()
    rng = random.Random(seed)

    # Other IDs run while the broken burst arrives
    background_traffic(env, rng, ids=(1, 2, 3, 4, 5, 6), bursts=30)
    await env.fabric.wait_for(lambda: len(env.home.log) >= 8, 4000, "background write-lines")
    broken = write_with_wlast(env, awid=9, addr=0x60_0000, length=length, wlast_beat=wlast_beat)
    assert broken.expect.faults == [bm.FC_WLAST] and broken.expect.resp == {bm.SLVERR}
    env.expect_fault(bm.FC_WLAST)
    env.fatal_expected = True
    env.relax_outstanding()
    broken.expect.resp = {bm.SLVERR}

    await env.wait_state(bm.STATE_SAFE)
    await env.wait_all()
    if broken.bresp != bm.SLVERR:
        env.error(f"burst with a disagreeing WLAST answered {broken.bresp}")
    await check_first_fault(env, bm.FC_WLAST, 0)
    refused = env.write(awid=20, addr=0x61_0000, length=2)
    assert refused.expect.resp == {bm.SLVERR}
    await env.wait_all()
    await env.check_failed_domains()
    await env.resume()

    # The port stays closed to writes until reset, and reads still work
    dropped = env.write(awid=21, addr=0x62_0000, length=2)
    assert dropped.expect.resp == {bm.SLVERR}
    env.read(arid=21, addr=0x40_1000, length=2)
    await env.wait_all()
    for record in env.home.log:
        if record.line in (0x61_0000, 0x62_0000):
            env.error(f"write-line to {record.line:#x} after the WLAST fault")
    await env.finish()


# WLAST AGAINST LEN
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def early_wlast_in_traffic(dut):
    await wlast_in_traffic(dut, seed=301, wlast_beat=3, length=8)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def missing_wlast_in_traffic(dut):
    await wlast_in_traffic(dut, seed=302, wlast_beat=8, length=8)


# WATCHDOG UNDER MERGES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def heavy_same_line_merging(dut):
    env = X1Env(dut, seed=303, round_trip=80)
    await env.start()
    rng = random.Random(303)
    merges = [0]
    cocotb.start_soon(count_merges(env, merges))

    # Short writes of each ID into a few lines, so most of them merge into the ID's tail tracker
    # while it waits for ownership. Two-line bursts start in the upper half of the tail's line.
    for round_number in range(2):
        for number in range(24):
            for awid in range(8):
                line = 0x70_0000 + 0x1000 * awid + 64 * ((number // 6) % 3)
                if number % 5 == 4:
                    env.write(awid=awid, addr=line + 32, length=2)
                else:
                    offset = 8 * rng.randrange(8)
                    env.write(awid=awid, addr=line + offset, length=1, size=3)
        await env.wait_all()
        # The same again in one per-port domain, where every ID merges into the port's tail
        if round_number == 0:
            await env.set_dmode(bm.DMODE_PER_PORT)
    env.check_memory()
    dut._log.info("%d merges of one burst's line into another burst's tracker", merges[0])
    if merges[0] < 100:
        env.error(f"only {merges[0]} merges between bursts")
    await env.finish()
