import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env
from dv.model import bridge as bm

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
