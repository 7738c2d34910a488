import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.env_x4 import PORTS, X4Env, random_burst
from dv.model import bridge as bm

LIMIT_US = 600
MERGE_VALID_BIT = 20  # top bit of the write engine's merge event


# HELPERS
def background_traffic(env, rng, ports, bursts):
    for number in range(bursts):
        port = ports[number % len(ports)]
        awid = (number // len(ports)) % 4
        base = 0x100_0000 * (port + 1) + 0x1_0000 * awid
        env.write(awid=awid, port=port, **random_burst(rng, base, 0x8000))
        if number % 3 == 0:
            env.read(arid=awid, port=port, **random_burst(rng, base + 0x8000, 0x8000))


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


async def wlast_in_traffic(dut, seed, port, wlast_beat, length):
    env = X4Env(dut, seed=seed)
    await env.start()
    rng = random.Random(seed)

    # Every port runs while one of them sends the broken burst
    background_traffic(env, rng, ports=range(PORTS), bursts=40)
    await env.fabric.wait_for(lambda: len(env.home.log) >= 8, 4000, "background write-lines")
    broken = env.write(awid=5, addr=0x600_0000, length=length, port=port, wlast_beat=wlast_beat)
    assert broken.expect.faults == [bm.FC_WLAST] and broken.expect.resp == {bm.SLVERR}
    env.expect_fault(bm.FC_WLAST)
    env.fatal_expected = True
    env.relax_outstanding()
    broken.expect.resp = {bm.SLVERR}

    await env.wait_state(bm.STATE_SAFE)
    await env.wait_all()
    if broken.bresp != bm.SLVERR:
        env.error(f"burst with a disagreeing WLAST answered {broken.bresp}")
    await check_first_fault(env, bm.FC_WLAST, port)
    await env.check_failed_domains()
    await env.resume()

    # The broken port drops every write until reset, while the other ports write again
    dropped = env.write(awid=6, addr=0x610_0000, length=4, port=port)
    assert dropped.expect.resp == {bm.SLVERR}
    other = (port + 1) % PORTS
    written = env.write(awid=6, addr=0x620_0000, length=4, port=other)
    assert written.expect.resp == {bm.OKAY}
    env.read(arid=6, addr=0x610_0000, length=4, port=port)
    await env.wait_all()
    for record in env.home.log:
        if record.line == 0x610_0000:
            env.error(f"write-line to {record.line:#x} on the port after its WLAST fault")
    env.check_memory()
    await env.finish()


# WLAST AGAINST LEN
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def early_wlast_in_traffic(dut):
    await wlast_in_traffic(dut, seed=401, port=2, wlast_beat=5, length=12)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def missing_wlast_in_traffic(dut):
    await wlast_in_traffic(dut, seed=402, port=1, wlast_beat=12, length=12)


# WATCHDOG UNDER MERGES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def heavy_same_line_merging(dut):
    env = X4Env(dut, seed=403, round_trip=80)
    await env.start()
    rng = random.Random(403)
    merges = [0]
    cocotb.start_soon(count_merges(env, merges))

    # Port 3 runs one per-port domain, so its IDs merge into each other's lines as well
    await env.set_dmode(bm.DMODE_PER_PORT, port=3)
    for number in range(16):
        for port in range(PORTS):
            for awid in range(4):
                line = 0x100_0000 * (port + 1) + 0x1000 * awid + 64 * ((number // 4) % 3)
                if port == 3:
                    line = 0x400_0000 + 64 * ((number // 4) % 3)
                if number % 5 == 4:
                    env.write(awid=awid, addr=line + 48, length=2, port=port)
                else:
                    offset = 4 * rng.randrange(16)
                    env.write(awid=awid, addr=line + offset, length=1, size=2, port=port)
    await env.wait_all()
    env.check_memory()
    dut._log.info("%d merges of one burst's line into another burst's tracker", merges[0])
    if merges[0] < 100:
        env.error(f"only {merges[0]} merges between bursts")
    await env.finish()
