import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import FAULT_REPORT_LIMIT, X1Env
from dv.model import bridge as bm

INJECTED_BIT = 3

# Point: name, codes it may raise, traffic that carries it, where the flipped transfer is seen
POINTS = {
    0: ("AW", {bm.FC_AW_ADDR_PAR, bm.FC_AW_CTL_PAR}, "write", "aw"),
    1: ("W", {bm.FC_W_PAR}, "write", "w"),
    2: ("AR", {bm.FC_AR_ADDR_PAR, bm.FC_AR_CTL_PAR}, "read", "ar"),
    5: ("DAT in", {8, 11}, "read", "dati"),
    6: ("REQ", {12}, "write", "req"),
    7: ("DAT out", {13, 14}, "write", "dato"),
    9: ("B", {16}, "write", "b"),
    10: ("R", {17, 18}, "read", "r"),
    11: ("write buffer", {bm.FC_WBUF_PAR}, "write", None),
    12: ("reorder buffer", {bm.FC_ROB_PAR}, "read", None),
    13: ("grant timeout", {19}, "write", None),
    14: ("watchdog", {22}, "two writes", None),
}


def transfer_cycle(env, handle, channel, armed):
    if channel == "aw":
        return handle.aw_cycle
    if channel == "w":
        return env.w_first_cycle
    if channel == "ar":
        return handle.ar_cycle
    if channel == "b":
        return next((cycle for cycle in env.b_cycles if cycle >= armed), None)
    if channel == "r":
        return next((cycle for cycle in env.r_beat_cycles if cycle >= armed), None)
    if channel in env.flit_cycles:
        return next((cycle for cycle in env.flit_cycles[channel] if cycle >= armed), None)
    return None


@cocotb.parametrize(point=list(POINTS))
@cocotb.test(timeout_time=200, timeout_unit="us")
async def injected_flip_is_reported(dut, point):
    name, codes, traffic, channel = POINTS[point]
    env = X1Env(dut, seed=80 + point, backpressure=0, gaps=0)
    env.allow_pin_parity = True
    # A flipped B or R header may carry another ID or RLAST, so those are only counted
    env.pins_only = channel in ("b", "r")
    env.allowed_faults = set(codes)
    if channel in ("req", "dato", "dati"):
        env.flit_cycles[channel] = []
    if channel in ("req", "dato"):
        env.fabric.expect_bad_parity(channel, 2)
    await env.start()

    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (INJECTED_BIT << 8) | point)
    armed = env.fabric.now()
    # The flipped transfer may end in SLVERR, as the fault table says
    if traffic == "read":
        handle = env.read(arid=1, addr=0x10_0000, length=2)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.check_data = False
    else:
        for number in range(2 if traffic == "two writes" else 1):
            handle = env.write(awid=1, addr=0x10_0000 + 64 * number, length=2)
            handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await env.fabric.wait_for(lambda: any(cycle >= armed for cycle, _ in env.fault_events), 3000,
                              f"a fault from the {name} injection point")
    cycle, code = next(event for event in env.fault_events if event[0] >= armed)
    if code not in codes:
        env.error(f"{name} injection reported fault {code}, expected one of {sorted(codes)}")
    seen = transfer_cycle(env, handle, channel, armed)
    if channel is not None:
        if seen is None:
            env.error(f"no {channel} transfer seen for the {name} injection")
        elif not 0 <= cycle - seen <= FAULT_REPORT_LIMIT:
            env.error(f"{name} fault reported {cycle - seen} cycles after its transfer, limit "
                      f"{FAULT_REPORT_LIMIT}")
        else:
            dut._log.info("%s fault %d reported %d cycles after the transfer", name, code, cycle - seen)

    status = await env.reg_read(bm.REG_FAULT_STATUS)
    if not (status >> code) & 1:
        env.error(f"FAULT_STATUS {status:#x} lacks fault {code}")
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 7) & 1:
        env.error(f"STATE {state:#x} still shows the injection armed after it acted")
    fatal = int(dut.fault_fatal_o.value)
    if fatal != int(code in bm.FATAL_DEFAULT):
        env.error(f"fault_fatal_o is {fatal} after fault {code}")

    # A reset clears the log and the safe state; the bridge then works as new
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.allow_pin_parity = False
    env.pins_only = False
    env.write(awid=2, addr=0x20_0000, length=2)
    env.read(arid=2, addr=0x20_1000, length=2)
    await env.finish()


async def arm_twice(env, value, on_cycle=None):
    """Two INJ_CTRL writes with no idle cycle between them, driven on the APB pins. The first arm
    takes effect two cycles after the start, and on_cycle(n) is called at the start of cycle n."""
    dut = env.dut
    while not env.apb.empty_tx:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 3)
    for number in range(2):
        if on_cycle:
            on_cycle(2 * number)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = bm.REG_INJ_CTRL
        dut.s_apb_pwrite.value = 1
        dut.s_apb_pwdata.value = value
        dut.s_apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        if on_cycle:
            on_cycle(2 * number + 1)
        dut.s_apb_penable.value = 1
        await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_pstrb.value = 0


# Point, bit and the code of its flip, for points whose transfers stream in every cycle
REARM_POINTS = {
    10: (20, 18),  # R data bit 9, R data parity at the pins
    12: (INJECTED_BIT, bm.FC_ROB_PAR),
}


@cocotb.parametrize(point=list(REARM_POINTS))
@cocotb.test(timeout_time=200, timeout_unit="us")
async def arm_written_after_a_fire_takes_effect(dut, point):
    """Two arms two cycles apart while reads stream: the first flips a beat at once, and the
    second, written in the cycle after that fire or the one after, flips a later beat."""
    bit, code = REARM_POINTS[point]
    env = X1Env(dut, seed=120 + point, backpressure=0, gaps=0)
    env.allow_pin_parity = True
    env.allowed_faults = {code}
    await env.start()

    # R is held until the reorder buffer is full, so the beats then leave in every cycle
    env.r_sink.pause = True
    for number in range(16):
        handle = env.read(arid=number % 4, addr=0x30_0000 + 0x400 * number, length=16)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.check_data = False
    await ClockCycles(dut.clk, 600)
    env.r_sink.pause = False

    def streaming():
        recent = env.r_beat_cycles[-4:]
        return len(recent) == 4 and recent[3] - recent[0] == 3 and env.cycle - recent[3] <= 1

    await env.fabric.wait_for(streaming, 2000, "four R beats in four cycles")
    armed = env.cycle
    await arm_twice(env, (1 << 31) | (bit << 8) | point)
    await env.wait_all()
    await ClockCycles(dut.clk, FAULT_REPORT_LIMIT + 4)
    flips = [cycle for cycle, seen in env.fault_events if seen == code and cycle >= armed]
    if len(flips) != 2:
        env.error(f"{len(flips)} faults {code} after two arms at point {point}, want 2")
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 7) & 1:
        env.error(f"STATE {state:#x} still shows an injection armed")
    await env.finish()


@cocotb.parametrize(release=[0, 1])
@cocotb.test(timeout_time=200, timeout_unit="us")
async def arm_written_as_r_resumes(dut, release):
    """Two R arms two cycles apart while RREADY is held low, with RREADY released at the start of
    the first write or one cycle later. With the later release the first flip is taken a cycle
    after its arm, so the second arm is written in the cycle in which that fire is reported."""
    env = X1Env(dut, seed=130 + release, backpressure=0, gaps=0)
    env.allow_pin_parity = True
    env.allowed_faults = {18}
    await env.start()

    env.r_sink.pause = True
    for number in range(16):
        handle = env.read(arid=number % 4, addr=0x31_0000 + 0x400 * number, length=16)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.check_data = False
    await ClockCycles(dut.clk, 600)
    armed = env.cycle

    def resume(cycle):
        if cycle == release:
            env.r_sink.pause = False

    await arm_twice(env, (1 << 31) | (20 << 8) | 10, resume)
    env.r_sink.pause = False
    await env.wait_all()
    await ClockCycles(dut.clk, FAULT_REPORT_LIMIT + 4)
    flips = [cycle for cycle, seen in env.fault_events if seen == 18 and cycle >= armed]
    if len(flips) != 2:
        env.error(f"{len(flips)} faults 18 after two arms, want 2")
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 7) & 1:
        env.error(f"STATE {state:#x} still shows an injection armed")
    await env.finish()
