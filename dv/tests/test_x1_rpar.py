import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import FAULT_REPORT_LIMIT, X1Env
from dv.model import bridge as bm

FC_R_DATA_PAR = 18
INJ_DATI, INJ_R, INJ_ROB = 5, 10, 12
R_HEADER_BITS = 11  # ID (6), response (2), last, header parity (2)
DATA_BITS = 256
LANES = DATA_BITS // 8
READS_PER_FLIP = 3
BEATS_PER_LINE = 2


def odd_parity(data):
    return sum((((data >> (8 * lane)) & 0xFF).bit_count() % 2 == 0) << lane for lane in range(LANES))


class RPins:
    """Every R beat on the pins, with its first cycle there and the cycle of its handshake."""

    def __init__(self, env):
        self.env = env
        self.beats = []

    async def run(self):
        dut = self.env.dut
        held = False
        start = None
        while True:
            await RisingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                held = False
                continue
            valid = int(dut.s_axi_rvalid.value)
            ready = int(dut.s_axi_rready.value)
            now = self.env.fabric.now()
            if valid and not held:
                start = now
            if valid and ready:
                self.beats.append(dict(start=start, cycle=now, rid=int(dut.s_axi_rid.value),
                                       resp=int(dut.s_axi_rresp.value), data=int(dut.s_axi_rdata.value),
                                       par=int(dut.s_axi_rdata_par.value)))
            held = bool(valid and not ready)


def expected_beats(handle):
    """Data and parity of each beat of a full-width read, from the home's lines at its AR."""
    beats = []
    for index in range(handle.expect.length):
        lanes = handle.expect.expected_lanes(index, lambda line: handle.snapshot[line])
        data = sum(byte << (8 * lane) for lane, byte in lanes.items())
        beats.append((data, odd_parity(data)))
    return beats


def codes_between(env, code, first, last):
    return [cycle for cycle, seen in env.fault_events if seen == code and first <= cycle <= last]


# DATA AND PARITY FLIPS ON OKAY BEATS
@cocotb.test(timeout_time=400, timeout_unit="us")
async def data_flip_is_logged_and_delivered(dut):
    """Point 10 flips a data or data parity bit of the next R beat while reads and writes run. The
    beat leaves OKAY with the flipped bit, FC_R_DATA_PAR is logged with the port as index within
    the reporting bound, and every other beat and write is untouched."""
    env = X1Env(dut, seed=1801, backpressure=0.3, gaps=0.2)
    await env.start()
    pins = RPins(env)
    cocotb.start_soon(pins.run())
    rng = random.Random(1801)

    # Lane 0 and lane 31 ends, then random data and parity bits
    bits = [R_HEADER_BITS, R_HEADER_BITS + 7, R_HEADER_BITS + DATA_BITS - 1,
            R_HEADER_BITS + DATA_BITS, R_HEADER_BITS + DATA_BITS + LANES - 1]
    bits += rng.sample(range(R_HEADER_BITS, R_HEADER_BITS + DATA_BITS + LANES), 7)

    line = 0x40_0000
    for number, bit in enumerate(bits):
        await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | INJ_R)
        armed = env.fabric.now()
        first_beat = len(pins.beats)
        reads = []
        for arid in range(READS_PER_FLIP):
            handle = env.read(arid=arid, addr=line, length=BEATS_PER_LINE)
            handle.check_data = False
            handle.bad_parity_ok = True
            reads.append(handle)
            line += 0x40
        env.write(awid=number % 4, addr=0x60_0000 + 0x40 * number, length=BEATS_PER_LINE)
        for handle in reads:
            await handle.wait()

        beats = pins.beats[first_beat:]
        flipped = []
        for handle in reads:
            own = [beat for beat in beats if beat["rid"] == handle.expect.arid]
            for index, (data, parity) in enumerate(expected_beats(handle)):
                beat = own[index]
                if beat["resp"] != bm.OKAY:
                    env.error(f"bit {bit}: RRESP {beat['resp']} on beat {index} of ID {beat['rid']}")
                if beat["data"] != data or beat["par"] != parity:
                    flipped.append((beat, beat["data"] ^ data, beat["par"] ^ parity))
        if len(flipped) != 1:
            env.error(f"bit {bit}: {len(flipped)} beats differ from the home, one expected")
            continue
        beat, data_diff, par_diff = flipped[0]
        want = 1 << (bit - R_HEADER_BITS)
        if (par_diff << DATA_BITS | data_diff) != want:
            env.error(f"bit {bit}: beat carries data flips {data_diff:#x} and parity flips {par_diff:#x}")
        if beat is not beats[0]:
            env.error(f"bit {bit}: the flip landed on beat {beats.index(beat)} after the arm, not the first")

        await ClockCycles(dut.clk, FAULT_REPORT_LIMIT + 2)
        reported = codes_between(env, FC_R_DATA_PAR, armed, env.fabric.now())
        if len(reported) != 1:
            env.error(f"bit {bit}: {len(reported)} FC_R_DATA_PAR events after the arm, one expected")
        elif not 0 <= reported[0] - beat["start"] <= FAULT_REPORT_LIMIT:
            env.error(f"bit {bit}: FC_R_DATA_PAR {reported[0] - beat['start']} cycles after the beat")
        else:
            dut._log.info("bit %d: FC_R_DATA_PAR %d cycles after the beat reached the pins", bit,
                          reported[0] - beat["start"])
        env.expect_fault(FC_R_DATA_PAR, beat["start"])

        first = await env.reg_read(bm.REG_FAULT_FIRST)
        if first != (1 << 31) | FC_R_DATA_PAR:
            env.error(f"bit {bit}: FAULT_FIRST {first:#010x}, expected code 18 on port 0")
        if int(dut.fault_fatal_o.value):
            env.error(f"bit {bit}: fault_fatal_o set by a logged class")
        await env.clear_fault_status()

    # Traffic after the flips, checked in full
    for number in range(4):
        env.write(awid=number, addr=0x70_0000 + 0x40 * number, length=BEATS_PER_LINE)
        env.read(arid=number, addr=0x40_0000 + 0x40 * number, length=BEATS_PER_LINE)
    await env.finish()


# ERROR BEATS WITH KNOWN-BAD DATA
# Point: name, fault code, flipped bit (a data bit of the row or beat)
ERROR_SOURCES = {
    INJ_ROB: ("reorder buffer", bm.FC_ROB_PAR, 37),
    INJ_DATI: ("DAT in", bm.FC_DATI_PAR, 37),
}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def error_beat_is_not_reported_again(dut):
    """A beat answered SLVERR because its data was known bad upstream leaves with that data and its
    parity, and the R egress does not report FC_R_DATA_PAR for it."""
    env = X1Env(dut, seed=1802, backpressure=0, gaps=0)
    env.allow_pin_parity = True
    await env.start()
    pins = RPins(env)
    cocotb.start_soon(pins.run())

    line = 0x50_0000
    for point, (name, code, bit) in ERROR_SOURCES.items():
        await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (bit << 8) | point)
        armed = env.fabric.now()
        first_beat = len(pins.beats)
        handle = env.read(arid=1, addr=line, length=BEATS_PER_LINE)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.check_data = False
        line += 0x40
        await handle.wait()
        await ClockCycles(dut.clk, FAULT_REPORT_LIMIT + 2)
        env.expect_fault(code)

        beats = pins.beats[first_beat:]
        bad = [beat for beat in beats if beat["resp"] == bm.SLVERR and beat["par"] != odd_parity(beat["data"])]
        if not bad:
            env.error(f"{name}: no SLVERR beat left with bad data parity, so the case does not reach the check")
        okay_bad = [beat for beat in beats if beat["resp"] == bm.OKAY and beat["par"] != odd_parity(beat["data"])]
        if okay_bad:
            env.error(f"{name}: {len(okay_bad)} OKAY beats with bad data parity")
        if codes_between(env, FC_R_DATA_PAR, armed, env.fabric.now()):
            env.error(f"{name}: FC_R_DATA_PAR reported for a beat already answered SLVERR")
        if not codes_between(env, code, armed, env.fabric.now()):
            env.error(f"{name}: fault {code} not reported")
        dut._log.info("%s: %d SLVERR beats with bad parity, no FC_R_DATA_PAR", name, len(bad))
        status = await env.reg_read(bm.REG_FAULT_STATUS)
        if (status >> FC_R_DATA_PAR) & 1:
            env.error(f"{name}: FAULT_STATUS {status:#010x} holds FC_R_DATA_PAR")
        await env.clear_fault_status()

    env.allow_pin_parity = False
    for number in range(4):
        env.read(arid=number, addr=0x50_1000 + 0x40 * number, length=BEATS_PER_LINE)
    await env.finish()
