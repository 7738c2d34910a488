import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env, random_burst
from dv.model import bridge as bm

LIMIT_US = 400


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def aw_address_and_attribute_parity(dut):
    env = X1Env(dut, seed=41)
    await env.start()

    # Address byte 2 and attribute bytes 3 and 4: not performed, SLVERR, domain failed
    for awid, addr_bytes, ctl_bytes in ((3, (2,), ()), (4, (), (bm.CTL_ATTR,)), (7, (), (bm.CTL_PROT,))):
        bad = env.write(awid=awid, addr=0x10_0000 + 0x1000 * awid, length=2,
                        aw_addr_par=addr_bytes, aw_ctl_par=ctl_bytes)
        assert bad.expect.resp == {bm.SLVERR}
        await bad.wait()
        env.write(awid=awid, addr=0x10_0040 + 0x1000 * awid, length=2)
    env.write(awid=8, addr=0x20_0000, length=2)
    await env.wait_all()
    await env.clear_failed_domains([3, 4, 7])
    env.write(awid=3, addr=0x10_3080, length=2)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def ar_address_and_attribute_parity(dut):
    env = X1Env(dut, seed=42)
    await env.start()
    for arid, addr_bytes, ctl_bytes in ((1, (0,), ()), (2, (4,), ()), (3, (), (bm.CTL_ATTR,))):
        bad = env.read(arid=arid, addr=0x30_0000 + 0x100 * arid, length=4,
                       ar_addr_par=addr_bytes, ar_ctl_par=ctl_bytes)
        assert bad.expect.resp == {bm.SLVERR}
        env.read(arid=arid, addr=0x30_0800 + 0x100 * arid, length=4)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_parity_after_committed_lines(dut):
    env = X1Env(dut, seed=43)
    await env.start()

    # Four lines; the fault sits on beat 6, so lines 0 to 2 were handed on and stay written
    for awid, kind in ((10, "data"), (11, "strobe"), (12, "last")):
        beat = 6 if kind != "last" else 7
        handle = env.write(awid=awid, addr=0x40_0000 + 0x1000 * awid, length=8, w_par_beat=beat,
                           w_par=kind)
        assert len(handle.expect.lines) == 3
        await handle.wait()
        # A flag written after the lost data must not become visible
        flag = env.write(awid=awid, addr=0x40_0800 + 0x1000 * awid, length=1)
        assert flag.expect.resp == {bm.SLVERR}
        await flag.wait()
    await env.wait_all()
    env.check_memory()
    await env.clear_failed_domains([10, 11, 12])
    env.write(awid=10, addr=0x40_A900, length=2)
    await env.finish()


async def safe_state_round_trip(env):
    await env.wait_state(bm.STATE_SAFE)
    refused = env.write(awid=20, addr=0x50_0000, length=2)
    env.read(arid=20, addr=0x50_0000, length=2)
    assert refused.expect.resp == {bm.SLVERR}
    await env.wait_all()
    await env.resume()
    env.write(awid=21, addr=0x50_1000, length=2)
    env.read(arid=21, addr=0x50_2000, length=2)
    await env.wait_all()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def aw_control_parity_is_fatal(dut):
    env = X1Env(dut, seed=44)
    await env.start()
    env.write(awid=1, addr=0x60_0000, length=2)
    await env.wait_all()

    # No response on a corrupted ID; the W beats are still taken
    fatal = env.write(awid=2, addr=0x60_1000, length=4, aw_ctl_par=(bm.CTL_ID,))
    assert not fatal.expect.answered
    await env.fabric.wait_for(lambda: fatal.w_done_cycle is not None, 2000, "W beats of the burst")
    await safe_state_round_trip(env)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def ar_control_parity_is_fatal(dut):
    env = X1Env(dut, seed=45)
    await env.start()
    fatal = env.read(arid=3, addr=0x70_0000, length=2, ar_ctl_par=(bm.CTL_LEN,))
    assert not fatal.expect.answered
    await safe_state_round_trip(env)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dat_in_data_parity(dut):
    env = X1Env(dut, seed=46)
    await env.start()

    # A data bit flipped on the fabric: the piece ends SLVERR with the data and parity as received
    flip = env.fabric.inject_flip("dati", 77)
    bad = env.read(arid=2, addr=0x10_0000, length=2)
    bad.allowed_resp = {bm.SLVERR}
    bad.bad_parity_ok = True
    bad.check_data = False
    await bad.wait()
    env.expect_fault(bm.FC_DATI_PAR, flip["done"] + 1)
    lane = 77 // 8
    seen = (bad.rdata[0] >> (8 * lane)) & 0xFF
    if seen != env.home.read_line(0x10_0000)[lane] ^ (1 << (77 % 8)):
        env.error(f"R byte {lane} is {seen:#04x}, not the flipped byte as received")
    env.read(arid=2, addr=0x10_0040, length=2)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def injection_register_flips_w(dut):
    env = X1Env(dut, seed=47)
    await env.start()

    # Point 1 (W), bit 3: the next W beat reaches the parity check with a wrong bit
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (3 << 8) | 1)
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 7) & 1:
        env.error(f"STATE {state:#x} does not show the injection armed")
    bad = env.write(awid=9, addr=0x20_0000, length=2, w_par_beat=0, w_par="register")
    await bad.wait()
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 7) & 1:
        env.error(f"STATE {state:#x} still shows the injection armed after the flip")
    await env.clear_failed_domains([9])
    env.write(awid=9, addr=0x20_0040, length=2)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_parity_after_earlier_lines_are_visible(dut):
    env = X1Env(dut, seed=48, backpressure=0, gaps=0)
    await env.start()

    # Beats of lines 0 to 2 go first; the bad beat follows once those lines are at the home
    handle = env.write(awid=13, addr=0x48_0000, length=8, w_par_beat=6, w_hold_after=6)
    await env.fabric.wait_for(lambda: len(env.home.log) == 3, 2000, "three write-lines at the home")
    env.release_w(handle)
    await handle.wait()
    env.check_memory()
    await env.clear_failed_domains([13])
    env.write(awid=13, addr=0x48_1000, length=2)
    await env.finish()


@cocotb.parametrize(seed=[201, 202, 203])
@cocotb.test(timeout_time=LIMIT_US * 3, timeout_unit="us")
async def random_errors_and_failed_domains(dut, seed):
    rng = random.Random(seed)
    env = X1Env(dut, seed=seed, backpressure=rng.choice((0, 0.3, 0.7)), gaps=rng.choice((0, 0.3)))
    await env.start()
    mode = rng.choice((bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED))
    if mode != bm.DMODE_PER_ID:
        await env.set_dmode(mode)
    await env.set_window(0, bm.Window(en=True, size_log2=24, base=0, target=0))

    # W parity, AW address parity and window misses among ordinary writes; failed domains stay failed
    for _ in range(120):
        awid = rng.randrange(16)
        if rng.random() < 0.6:
            shape = random_burst(rng, 0x20_0000 + 0x1000 * awid, 0x1000, max_length=rng.choice((4, 16)))
            draw = rng.random()
            extra = {}
            if draw < 0.08:
                extra = dict(w_par_beat=rng.randrange(shape["length"]),
                             w_par=rng.choice(("data", "strobe", "last")))
            elif draw < 0.12:
                extra = dict(aw_addr_par=(rng.randrange(5),))
            elif draw < 0.15:
                shape["addr"] = 0x400_0000 + shape["addr"] % 0x1000
            env.write(awid=awid, **shape, **extra)
        else:
            extra = dict(ar_addr_par=(rng.randrange(5),)) if rng.random() < 0.08 else {}
            env.read(arid=awid, **random_burst(rng, 0x60_0000, 0x8000), **extra)
        if rng.random() < 0.05:
            await ClockCycles(dut.clk, rng.randrange(100))
    await env.wait_all(timeout_cycles=60000)
    env.check_memory()
    await env.finish()
