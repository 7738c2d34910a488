import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT, OP_RELEASE, OP_WR_ACK, OP_WR_LINE

INJECTED_BIT = 3
BEATS_PER_LINE = 4

# Point: name, fault code of a flipped address or data bit 3
POINTS = {
    0: ("AW", bm.FC_AW_ADDR_PAR),
    1: ("W", bm.FC_W_PAR),
    2: ("AR", bm.FC_AR_ADDR_PAR),
}


def base_of(port):
    return 0x100_0000 * (port + 1)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def ingress_injection_on_each_port(dut):
    """INJ_CTRL flips the next AW, W or AR transfer; with one port busy at a time that transfer is
    on the busy port, which FAULT_FIRST names as the index."""
    env = X4Env(dut, seed=601, backpressure=0, gaps=0)
    await env.start()
    offset = 0
    for point, (name, code) in POINTS.items():
        for port in range(PORTS):
            await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (INJECTED_BIT << 8) | point)
            state = await env.reg_read(bm.REG_STATE)
            if not (state >> 7) & 1:
                env.error(f"{name} on port {port}: STATE {state:#x} does not show the flip armed")
            addr = base_of(port) + 0x10_0000 + offset
            offset += 0x1000
            if name == "AR":
                handle = env.read(arid=port, addr=addr, length=BEATS_PER_LINE, port=port)
                handle.allowed_resp = {bm.SLVERR}
                handle.check_data = False
                await handle.wait()
                trigger = handle.ar_cycle
                if set(handle.rresp) != {bm.SLVERR}:
                    env.error(f"AR flip on port {port}: RRESP {handle.rresp}, SLVERR expected")
            else:
                env.ports[port].w_first_cycle = None
                handle = env.write(awid=port, addr=addr, length=BEATS_PER_LINE, port=port)
                handle.expect.resp = {bm.SLVERR}
                handle.expect.lines = []
                await handle.wait()
                trigger = handle.aw_cycle if name == "AW" else env.ports[port].w_first_cycle
            env.expect_fault(code, trigger)
            await ClockCycles(dut.clk, 20)

            state = await env.reg_read(bm.REG_STATE)
            if (state >> 7) & 1:
                env.error(f"{name} on port {port}: the flip is still armed after the transfer")
            first = await env.reg_read(bm.REG_FAULT_FIRST)
            if first != (1 << 31) | (port << 8) | code:
                env.error(f"{name} flip on port {port}: FAULT_FIRST {first:#010x}, expected code "
                          f"{code} with index {port}")
            await env.clear_fault_status()
            await env.check_failed_domains()

            # The port works normally afterwards
            env.write(awid=port, addr=addr + 0x800, length=BEATS_PER_LINE, port=port)
            env.read(arid=port, addr=addr + 0x800, length=BEATS_PER_LINE, port=port)
            await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.parametrize(point=[9, 10], port=list(range(PORTS)))
@cocotb.test(timeout_time=200, timeout_unit="us")
async def egress_injection_on_each_port(dut, point, port):
    """A flip of the B or R header after parity generation on one port is a fatal fault with that
    port as its index, reported within 16 cycles of the transfer."""
    code = 16 if point == 9 else 17
    env = X4Env(dut, seed=610 + 4 * (point - 9) + port, backpressure=0, gaps=0)
    # The flipped header may carry another ID, so B and R handshakes are only counted
    env.allow_pin_parity = True
    env.pins_only = True
    env.allowed_faults = {code}
    await env.start()
    side = env.ports[port]

    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | point)
    armed = env.fabric.now()
    addr = base_of(port) + 0x20_0000
    if point == 9:
        env.write(awid=1, addr=addr, length=BEATS_PER_LINE, port=port)
    else:
        env.read(arid=1, addr=addr, length=BEATS_PER_LINE, port=port)
    await env.fabric.wait_for(lambda: any(cycle >= armed for cycle, _ in env.fault_events), 3000,
                              "a fault from the injection")
    cycle, seen = next(event for event in env.fault_events if event[0] >= armed)
    cycles = side.b_cycles if point == 9 else side.r_beat_cycles
    transfer = next((when for when in cycles if when >= armed), None)
    if seen != code:
        env.error(f"point {point} on port {port} reported fault {seen}, {code} expected")
    if transfer is None:
        env.error(f"point {point} on port {port}: no transfer seen on the port")
    elif not 0 <= cycle - transfer <= 16:
        env.error(f"point {point} on port {port}: fault reported {cycle - transfer} cycles after "
                  f"the transfer")
    first = await env.reg_read(bm.REG_FAULT_FIRST)
    if first != (1 << 31) | (port << 8) | code:
        env.error(f"point {point} on port {port}: FAULT_FIRST {first:#010x}, expected code {code} "
                  f"with index {port}")
    if int(dut.fault_fatal_o.value) != 1:
        env.error(f"fault_fatal_o is low after fault {code}")

    # A reset clears the log and the safe state
    await env.reset()
    env.allow_pin_parity = False
    env.pins_only = False
    for other in range(PORTS):
        env.write(awid=2, addr=base_of(other) + 0x21_0000, length=BEATS_PER_LINE, port=other)
        env.read(arid=2, addr=base_of(other) + 0x21_0000, length=BEATS_PER_LINE, port=other)
    await env.finish()


# SEVERAL PORTS AT THE ARMED POINT
# Sets of ports that present their transfer in one cycle; the flip must land on the lowest.
TIE_SETS = ((0, 1, 2, 3), (1, 2, 3), (2, 3), (1, 3))
FC_B_EGR_PAR = 16
FC_R_DATA_PAR = 18
B_HEADER_PARITY_BIT = 6  # over the BID byte, so BID and BRESP stay intact at the pins
R_HEADER_BITS = 9  # ID (4), response (2), last, header parity (2)
R_DATA_BIT = R_HEADER_BITS + 12

# Points 9 and 10 lie at the entry of the port's output buffer, so the flip takes the first B or
# R beat that enters after the arm, behind the ones already held there.
OUT_BUFFER = 2
SETTLE_CYCLES = 40
DAT_BEATS_PER_LINE = 2


async def arm(env, point, bit):
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | point)
    return env.fabric.now()


async def check_one_fault(env, code, armed, port, what):
    """Exactly one report of code since the arm, and FAULT_FIRST names port."""
    await ClockCycles(env.dut.clk, 20)
    events = [cycle for cycle, seen in env.fault_events if seen == code and cycle >= armed]
    if len(events) != 1:
        env.error(f"{what}: fault {code} reported at cycles {events}, once expected")
    first = await env.reg_read(bm.REG_FAULT_FIRST)
    if first != (1 << 31) | (port << 8) | code:
        env.error(f"{what}: FAULT_FIRST {first:#010x}, expected code {code} with index {port}")
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 7) & 1:
        env.error(f"{what}: the flip is still armed")
    return events


def same_cycle(env, cycles, what):
    """The tie must be reached before the outcome means anything."""
    if None in cycles.values() or len(set(cycles.values())) != 1:
        env.error(f"{what}: the ports' transfers were not in one cycle {cycles}, so no tie")
        return False
    return True


def pause(env, ports, channel, value):
    for port in ports:
        getattr(env.ports[port], f"{channel}_source").pause = value


async def tie_aw(env, ports, base):
    lowest = min(ports)
    what = f"point 0, ports {ports}"
    pause(env, ports, "aw", True)
    pause(env, ports, "w", True)
    handles = {port: env.write(awid=2, addr=base(port), length=BEATS_PER_LINE, port=port,
                               aw_addr_par=(0,) if port == lowest else (), by_register=True)
               for port in ports}
    armed = await arm(env, 0, INJECTED_BIT)
    pause(env, ports, "aw", False)
    await env.fabric.wait_for(lambda: all(h.aw_cycle is not None for h in handles.values()), 500,
                              "the AW handshakes")
    same_cycle(env, {port: h.aw_cycle for port, h in handles.items()}, what)
    pause(env, ports, "w", False)
    await env.wait_all()
    await check_one_fault(env, bm.FC_AW_ADDR_PAR, armed, lowest, what)


async def tie_w(env, ports, base):
    lowest = min(ports)
    what = f"point 1, ports {ports}"
    pause(env, ports, "w", True)
    handles = {port: env.write(awid=2, addr=base(port), length=BEATS_PER_LINE, port=port,
                               w_par_beat=0 if port == lowest else None, by_register=True)
               for port in ports}
    await env.fabric.wait_for(lambda: all(h.aw_cycle is not None for h in handles.values()), 500,
                              "the AW handshakes")
    for port in ports:
        env.ports[port].w_first_cycle = None
    armed = await arm(env, 1, INJECTED_BIT)
    pause(env, ports, "w", False)
    await env.wait_all()
    same_cycle(env, {port: env.ports[port].w_first_cycle for port in ports}, what)
    await check_one_fault(env, bm.FC_W_PAR, armed, lowest, what)


async def tie_ar(env, ports, base):
    lowest = min(ports)
    what = f"point 2, ports {ports}"
    pause(env, ports, "ar", True)
    handles = {port: env.read(arid=2, addr=base(port), length=BEATS_PER_LINE, port=port,
                              ar_addr_par=(0,) if port == lowest else (), by_register=True)
               for port in ports}
    armed = await arm(env, 2, INJECTED_BIT)
    pause(env, ports, "ar", False)
    await env.wait_all()
    same_cycle(env, {port: h.ar_cycle for port, h in handles.items()}, what)
    await check_one_fault(env, bm.FC_AR_ADDR_PAR, armed, lowest, what)


async def hold_until_valid(env, ports, channel):
    """Wait until each port in ports shows BVALID or RVALID while its ready is held low."""
    pins = [env.ports[port].pin[f"{channel}valid"] for port in ports]
    await env.fabric.wait_for(lambda: all(int(pin.value) == 1 for pin in pins), 3000,
                              f"{channel.upper()}VALID on ports {ports}")


def hold_all(env, channel, value):
    for side in env.ports:
        if channel == "b":
            side.b_held = value
        else:
            side.r_held = value
    env._set_pauses()


async def settle(env, answered, what):
    """Wait for the home's last answer and then some cycles, so that each transfer has reached its
    port's output buffer or waits right behind it."""
    await env.fabric.wait_for(answered, 3000, what)
    await env.fabric.wait_idle()
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)


def dat_in_beats(flits, line):
    return sum(1 for _, channel, seen in flits.flits if channel == "dati" and seen[0].line == line)


def tie_at_buffer(env, ports, cycles, marks, held, total, what):
    """Handshake cycle of each port's first transfer behind the full output buffer.

    Nothing may leave while ready is held low, and each port must then pass total transfers, so
    that exactly OUT_BUFFER of them are ahead of the one that entered the buffer after the arm.
    """
    passed = {port: len(cycles(port)) - marks[port] for port in ports}
    if held != {port: 0 for port in ports} or passed != {port: total for port in ports}:
        env.error(f"{what}: transfers per port {held} while held and {passed} in all, "
                  f"0 and {total} expected")
        return None
    entered = {port: cycles(port)[marks[port] + OUT_BUFFER] for port in ports}
    if not same_cycle(env, entered, what):
        return None
    env.log.info("%s: transfer %d of every port handed over at cycle %d", what, OUT_BUFFER,
                 entered[min(ports)])
    return entered


async def tie_b(env, ports, base):
    lowest = min(ports)
    what = f"point 9, ports {ports}"
    env.allow_pin_parity = True
    hold_all(env, "b", True)
    marks = {port: len(env.ports[port].b_cycles) for port in ports}

    # Two B's fill each buffer and a third waits behind them
    flits = FlitLog(env.fabric)
    lines = {(port, number): base(port) + number * bm.LINE_BYTES for port in ports
             for number in range(OUT_BUFFER + 1)}
    for (port, _), line in lines.items():
        env.write(awid=2, addr=line, length=BEATS_PER_LINE, port=port)
    await hold_until_valid(env, ports, "b")
    await settle(env, lambda: all(flits.messages("rsp", OP_WR_ACK, line)
                                  for line in lines.values()), f"the write-acks of {what}")
    held = {port: len(env.ports[port].b_cycles) - marks[port] for port in ports}
    armed = await arm(env, 9, B_HEADER_PARITY_BIT)
    hold_all(env, "b", False)
    await env.wait_all()

    entered = tie_at_buffer(env, ports, lambda port: env.ports[port].b_cycles, marks, held,
                            OUT_BUFFER + 1, what)
    flipped = {port: env.ports[port].b_par_bad_cycles for port in range(PORTS)
               if env.ports[port].b_par_bad_cycles}
    if entered is not None:
        expected = {lowest: [entered[lowest]]}
        if flipped != expected:
            env.error(f"{what}: B handshakes with a wrong header parity {flipped}, {expected} "
                      f"expected")
        env.expect_fault(FC_B_EGR_PAR, entered[lowest])
    await check_one_fault(env, FC_B_EGR_PAR, armed, lowest, what)
    if int(env.dut.fault_fatal_o.value) != 1:
        env.error(f"{what}: fault_fatal_o is low after the B header fault")


async def tie_r(env, ports, base):
    lowest = min(ports)
    what = f"point 10, ports {ports}"
    hold_all(env, "r", True)
    marks = {port: len(env.ports[port].r_beat_cycles) for port in ports}

    # Beats 0 and 1 fill each buffer and beat 2 waits behind them
    flits = FlitLog(env.fabric)
    handles = {}
    for port in ports:
        handle = env.read(arid=2, addr=base(port), length=BEATS_PER_LINE, port=port)
        handle.check_data = False
        handle.bad_parity_ok = True
        handles[port] = handle
    await hold_until_valid(env, ports, "r")
    await settle(env, lambda: all(dat_in_beats(flits, base(port)) == DAT_BEATS_PER_LINE
                                  for port in ports), f"the read data of {what}")
    held = {port: len(env.ports[port].r_beat_cycles) - marks[port] for port in ports}
    armed = await arm(env, 10, R_DATA_BIT)
    hold_all(env, "r", False)
    await env.wait_all()

    entered = tie_at_buffer(env, ports, lambda port: env.ports[port].r_beat_cycles, marks, held,
                            BEATS_PER_LINE, what)
    flipped = []
    for port, handle in handles.items():
        for index, data in enumerate(handle.rdata):
            lanes = handle.expect.expected_lanes(index, lambda line: handle.snapshot[line])
            diff = data ^ sum(byte << (8 * lane) for lane, byte in lanes.items())
            if diff:
                flipped.append((port, index, hex(diff)))
    if flipped != [(lowest, OUT_BUFFER, hex(1 << (R_DATA_BIT - R_HEADER_BITS)))]:
        env.error(f"{what}: R beats changed (port, beat, bits) {flipped}, beat {OUT_BUFFER} of "
                  f"port {lowest} expected")
    if entered is not None:
        env.expect_fault(FC_R_DATA_PAR, entered[lowest])
    await check_one_fault(env, FC_R_DATA_PAR, armed, lowest, what)


TIES = {0: tie_aw, 1: tie_w, 2: tie_ar, 9: tie_b, 10: tie_r}


@cocotb.parametrize(point=list(TIES))
@cocotb.test(timeout_time=600, timeout_unit="us")
async def one_flip_when_ports_tie(dut, point):
    """A flip armed while several ports present a transfer at its point in one cycle changes the
    transfer of the lowest-numbered port alone, and is reported once with that port as index."""
    env = X4Env(dut, seed=620 + point, backpressure=0, gaps=0)
    await env.start()
    for number, ports in enumerate(TIE_SETS):
        def base(port, number=number):
            return base_of(port) + 0x40_0000 + 0x1000 * number
        await TIES[point](env, ports, base)
        if point == 9:
            # The B header fault is fatal, so each set starts from a reset
            await env.clear_fault_status()
            await env.reset()
            env.allow_pin_parity = False
            continue
        await env.clear_fault_status()
        await env.check_failed_domains()
    env.check_memory()
    await env.finish()


# RAM READ PORTS
# A row read is not seen at the pins, but it lies between two fabric events. A write buffer row is
# read for a commit, so after the line's grant and before the release that replaces its
# write-line. A reorder buffer row is read after the DAT in beat that filled it and before its R
# beat. A report within 16 cycles of the earlier event therefore meets the bound.
WBUF_BITS = (5, 200, 256 + 3, 288 + 7)  # data, data, lane parity, mask
ROB_BITS = (5, 200, 256 + 3, 256 + 30)  # data, data, data parity, data parity
ROB_ROW_BYTES = 32


def first_event(env, code, since):
    return next((cycle for cycle, seen in env.fault_events if seen == code and cycle >= since), None)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def ram_read_faults_against_fabric_events(dut):
    """Points 11 and 12 on every port, with the report counted from the grant of the line whose
    write buffer row was flipped, or from the DAT in beat of the flipped reorder buffer row."""
    env = X4Env(dut, seed=640, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    spans = {11: [], 12: []}
    for number, bit in enumerate(WBUF_BITS * 2):
        port = number % PORTS
        line = base_of(port) + 0x50_0000 + 0x1000 * number
        what = f"write buffer bit {bit} on port {port}"
        armed = await arm(env, 11, bit)
        handle = env.write(awid=3, addr=line, length=BEATS_PER_LINE, port=port)
        handle.expect.resp = {bm.SLVERR}
        handle.model_resp = {bm.SLVERR}
        handle.expect.lines = []
        env.model.failed.add(handle.expect.domain)
        await handle.wait()
        await ClockCycles(dut.clk, 20)
        grants = [cycle for cycle, _ in flits.messages("rsp", OP_GRANT, line) if cycle >= armed]
        releases = [cycle for cycle, _ in flits.messages("req", OP_RELEASE, line) if cycle >= armed]
        fault = first_event(env, bm.FC_WBUF_PAR, armed)
        if flits.messages("req", OP_WR_LINE, line):
            env.error(f"{what}: the line was written")
        if len(grants) != 1 or len(releases) != 1 or fault is None:
            env.error(f"{what}: grants {grants}, releases {releases}, report at {fault}")
            continue
        spans[11].append((fault - grants[0], releases[0] - fault))
        env.expect_fault(bm.FC_WBUF_PAR, grants[0])
        await env.clear_fault_status()
        await env.check_failed_domains()

    for number, bit in enumerate(ROB_BITS * 2):
        port = number % PORTS
        line = base_of(port) + 0x58_0000 + 0x1000 * number
        what = f"reorder buffer bit {bit} on port {port}"
        armed = await arm(env, 12, bit)
        handle = env.read(arid=3, addr=line, length=BEATS_PER_LINE, port=port)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.check_data = False
        handle.bad_parity_ok = True
        await handle.wait()
        await ClockCycles(dut.clk, 20)
        bad_beats = [index for index, resp in enumerate(handle.rresp) if resp == bm.SLVERR]
        rows = {index * bm.LINE_BYTES // BEATS_PER_LINE // ROB_ROW_BYTES for index in bad_beats}
        fault = first_event(env, bm.FC_ROB_PAR, armed)
        if len(rows) != 1 or fault is None:
            env.error(f"{what}: SLVERR beats {bad_beats}, report at {fault}")
            continue
        row = rows.pop()
        fills = [cycle for cycle, channel, seen in flits.flits
                 if channel == "dati" and cycle >= armed and seen[0].line == line and seen[1] == row]
        if len(fills) != 1:
            env.error(f"{what}: DAT in beats of row {row} at {fills}")
            continue
        spans[12].append((fault - fills[0], handle.r_cycles[bad_beats[0]] - fault))
        env.expect_fault(bm.FC_ROB_PAR, fills[0])
        await env.clear_fault_status()

    for point, name, event in ((11, "write buffer", "grant"), (12, "reorder buffer", "DAT in beat")):
        if spans[point]:
            after = [span[0] for span in spans[point]]
            ahead = [span[1] for span in spans[point]]
            dut._log.info("point %d (%s): report %d to %d cycles after the %s, and the pin event "
                          "that follows the row read %+d to %+d cycles from the report", point,
                          name, min(after), max(after), event, min(ahead), max(ahead))
            if max(after) > 16:
                env.error(f"point {point}: a report came {max(after)} cycles after the {event}, "
                          f"so the 16-cycle bound is not shown")
    env.check_memory()
    await env.finish()
