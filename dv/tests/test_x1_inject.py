import cocotb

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
