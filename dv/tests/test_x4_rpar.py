import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env
from dv.model import bridge as bm

FC_R_DATA_PAR = 18
INJ_R = 10
R_HEADER_BITS = 9  # ID (4), response (2), last, header parity (2)
DATA_BITS = 128
BEATS_PER_LINE = 4


def base_of(port):
    return 0x100_0000 * (port + 1)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def data_flip_on_each_port(dut):
    """Point 10 flips a data or data parity bit of the next R beat, with reads on one port and writes
    on the others. FC_R_DATA_PAR names that port, the beat leaves OKAY with the flip, and the
    writes are untouched."""
    env = X4Env(dut, seed=1811, backpressure=0, gaps=0)
    await env.start()
    number = 0
    for port in range(PORTS):
        for bit in (R_HEADER_BITS + 5 + 40 * port, R_HEADER_BITS + DATA_BITS + 3 * port):
            await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | INJ_R)
            armed = env.fabric.now()
            side = env.ports[port]
            addr = base_of(port) + 0x30_0000 + 0x40 * number
            number += 1
            handle = env.read(arid=1, addr=addr, length=BEATS_PER_LINE, port=port)
            handle.check_data = False
            handle.bad_parity_ok = True
            for other in range(PORTS):
                if other != port:
                    env.write(awid=2, addr=base_of(other) + 0x31_0000 + 0x40 * number,
                              length=BEATS_PER_LINE, port=other)
            await handle.wait()
            await ClockCycles(dut.clk, 20)

            transfer = next((when for when in side.r_beat_cycles if when >= armed), None)
            events = [cycle for cycle, code in env.fault_events if code == FC_R_DATA_PAR and cycle >= armed]
            if transfer is None or len(events) != 1 or not 0 <= events[0] - transfer <= 16:
                env.error(f"port {port} bit {bit}: FC_R_DATA_PAR at {events}, beat at {transfer}")
            else:
                env.expect_fault(FC_R_DATA_PAR, transfer)

            diffs = []
            for index, data in enumerate(handle.rdata):
                lanes = handle.expect.expected_lanes(index, lambda line: handle.snapshot[line])
                diffs.append(data ^ sum(byte << (8 * lane) for lane, byte in lanes.items()))
            want = [0] * BEATS_PER_LINE
            if bit < R_HEADER_BITS + DATA_BITS:
                want[0] = 1 << (bit - R_HEADER_BITS)
            if diffs != want or set(handle.rresp) != {bm.OKAY}:
                env.error(f"port {port} bit {bit}: RRESP {handle.rresp}, data flips "
                          f"{[hex(diff) for diff in diffs]}")

            first = await env.reg_read(bm.REG_FAULT_FIRST)
            if first != (1 << 31) | (port << 8) | FC_R_DATA_PAR:
                env.error(f"port {port} bit {bit}: FAULT_FIRST {first:#010x}, expected code 18 with "
                          f"index {port}")
            if int(dut.fault_fatal_o.value):
                env.error(f"port {port} bit {bit}: fault_fatal_o set by a logged class")
            await env.wait_all()
            await env.clear_fault_status()

    for port in range(PORTS):
        env.read(arid=3, addr=base_of(port) + 0x30_0000, length=BEATS_PER_LINE, port=port)
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def one_flip_with_reads_on_every_port(dut):
    """One armed flip at point 10 while every port returns read data changes exactly one R beat."""
    env = X4Env(dut, seed=1812, backpressure=0, gaps=0)
    env.allowed_faults = {FC_R_DATA_PAR}
    await env.start()
    bit = R_HEADER_BITS + 12
    reads = []
    for port in range(PORTS):
        for number in range(4):
            handle = env.read(arid=number, addr=base_of(port) + 0x32_0000 + 0x40 * number,
                              length=BEATS_PER_LINE, port=port)
            handle.check_data = False
            handle.bad_parity_ok = True
            reads.append(handle)
    # Armed once read data flows on the ports
    await env.fabric.wait_for(lambda: sum(len(side.r_beat_cycles) for side in env.ports) >= 2, 3000,
                              "read data on the ports")
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | INJ_R)
    await env.wait_all()
    await ClockCycles(dut.clk, 20)

    flipped = []
    for handle in reads:
        for index, data in enumerate(handle.rdata):
            lanes = handle.expect.expected_lanes(index, lambda line: handle.snapshot[line])
            if data != sum(byte << (8 * lane) for lane, byte in lanes.items()):
                flipped.append((handle.port, handle.expect.arid, index, handle.r_cycles[index]))
    if len(flipped) != 1:
        env.error(f"one flip changed {len(flipped)} R beats (port, ID, beat, cycle): {flipped}")
    events = [cycle for cycle, code in env.fault_events if code == FC_R_DATA_PAR]
    dut._log.info("flipped beats %s, FC_R_DATA_PAR events at %s", flipped, events)
    for _ in flipped:
        env.expect_fault(FC_R_DATA_PAR)
    await env.finish()
