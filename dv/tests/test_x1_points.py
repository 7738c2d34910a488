import cocotb

from dv.env.env import (
    FAULT_REPORT_LIMIT,
    Handshakes,
    SweepTraffic,
    forget_refused_write_lines,
    fresh_bridge,
    sweep_env,
    wait_fault_event,
)
from dv.model import bridge as bm

LIMIT_US = 2000
FATAL_CODES = {2, 4, 9, 10, 11, 12, 13, 15, 16, 17}
REPORT_WAIT = 400  # cycles allowed for the traffic to carry an armed flip
R_HEADER_BITS = 11  # ID (6), response, last, header parity


# INJECTION POINTS
POINTS = {
    0: ("AW", "write", "aw", 90),
    1: ("W", "write", "w", 326),
    2: ("AR", "read", "ar", 90),
    3: ("SNP", "snoop", "snp", 288),
    4: ("RSP", "write", "rsp", 288),
    5: ("DAT in", "read", "dati", 306),
    6: ("REQ", "write", "req", 288),
    7: ("DAT out", "write", "dato", 306),
    8: ("SRSP", "snoop", "srsp", 288),
    9: ("B", "write", "b", 10),
    10: ("R", "read", "r", R_HEADER_BITS + 256 + 32),
    11: ("write buffer", "write", None, 320),
    12: ("reorder buffer", "read", None, 288),
}


def expected_code(point, bit):
    if point in (0, 2):
        addr_code, ctl_code = (1, 2) if point == 0 else (3, 4)
        if bit < 40 or 80 <= bit < 85:
            return addr_code
        byte = (bit - 40) // 8 if bit < 80 else bit - 85
        return ctl_code if byte in bm.FATAL_CTL_BYTES else addr_code
    if point == 10:
        return 17 if bit < R_HEADER_BITS else 18
    fixed = {1: 5, 3: 9, 4: 10, 6: 12, 8: 15, 9: 16, 11: 6, 12: 7}
    if point in fixed:
        return fixed[point]
    if point == 5:
        return 8 if bit < 288 else 11
    return 14 if bit < 288 else 13


def transfer_cycle(env, handshakes, channel, since):
    if channel in handshakes.cycles:
        cycles = handshakes.cycles[channel]
    elif channel == "b":
        cycles = env.b_cycles
    elif channel == "r":
        cycles = env.r_beat_cycles
    else:
        cycles = env.flit_cycles[channel]
    return next((cycle for cycle in cycles if cycle >= since), None)


@cocotb.parametrize(point=list(POINTS))
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def injection_point_every_bit(dut, point):
    """INJ_CTRL flips each bit of the transfer at one point in turn; each flip is reported in time."""
    name, kind, channel, count = POINTS[point]
    env = sweep_env(dut, 520 + point)
    env.pins_only = channel in ("b", "r")
    env.allow_pin_parity = True
    await env.start()
    handshakes = Handshakes(env)
    cocotb.start_soon(handshakes.run())
    traffic = SweepTraffic(env)
    bits = sorted(range(count), key=lambda bit: expected_code(point, bit) in FATAL_CODES)
    if expected_code(point, bits[0]) not in FATAL_CODES:
        await env.set_dmode(bm.DMODE_RELAXED)
    latencies = []
    missing = []
    for bit in bits:
        code = expected_code(point, bit)
        if channel in ("req", "dato", "srsp"):
            env.fabric.expect_bad_parity(channel, 1)
        first = len(env.fault_events)
        await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | point)
        armed = env.fabric.now()
        traffic.start(kind)
        seen = await wait_fault_event(env, code, armed, REPORT_WAIT, first)
        if seen is None:
            missing.append(bit)
        elif channel is None:
            latencies.append(seen - armed)
        else:
            carried = transfer_cycle(env, handshakes, channel, armed - 1)
            latency = None if carried is None else seen - carried
            latencies.append(latency)
            if latency is None or not 0 <= latency <= FAULT_REPORT_LIMIT:
                env.error(f"{name} bit {bit}: fault {code} at cycle {seen}, transfer at {carried}")
        if code in FATAL_CODES:
            await fresh_bridge(env, relaxed=False)
        if channel in ("req", "dato", "srsp"):
            env.fabric.link.bad_parity_allowed[channel] = 0
    if missing:
        env.error(f"{name}: {len(missing)} of {count} flips not reported, bits {missing[:16]}")
    known = [latency for latency in latencies if latency is not None]
    dut._log.info("%s: %d bits flipped, report latency %s to %s cycles%s", name, count, min(known, default=None),
                  max(known, default=None), " from the arm (RAM point)" if channel is None else "")
    await env.wait_all(timeout_cycles=4000)
    forget_refused_write_lines(env)
    await env.finish(check_status=False)
