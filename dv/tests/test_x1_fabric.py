import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RD_DATA, OP_RELEASE, OP_SNP_INV, OP_SNP_RSP, OP_WR_ACK, OP_WR_LINE

LIMIT_US = 800
SNOOP_LIMIT = 6
RETRY_MAX = 4


class FlitLog:
    """Keeps every fabric message with its cycle, for checks on the order of events."""

    def __init__(self, env):
        self.env = env
        self.flits = []
        self.srsp_credit = {}  # snoop tag and cycle -> an SRSP credit was held when it left
        env.fabric.link.on_flit.append(self._seen)

    def _seen(self, cycle, channel, what):
        self.flits.append((cycle, channel, what))
        if channel == "snp":
            self.srsp_credit[(what.txn, cycle)] = self.env.fabric.link.held["srsp"] > 0

    def messages(self, channel, op=None, line=None):
        found = []
        for cycle, seen, what in self.flits:
            if seen != channel or not hasattr(what, "op"):
                continue
            if (op is None or what.op == op) and (line is None or what.line == line):
                found.append((cycle, what))
        return found


def write_line_order(env, lines):
    return [record.line for record in env.home.log if record.agent == 0 and record.line in lines]


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_overtakes_grant(dut):
    """A CPU request reaches the home just after the bridge's grant left, so SNP beats RSP."""
    env = X1Env(dut, seed=71, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env)
    lines = [0x40_0000 + 0x1000 * number for number in range(4)]
    cpus = [env.add_cpu(1 + number) for number in range(len(lines))]

    def on_flit(cycle, channel, what):
        if channel == "req" and what.op == OP_GET_OWN and what.line in lines:
            index = lines.index(what.line)
            cpus[index].write(what.line + 40, bytes([0xC0 | index]) * 8)

    env.fabric.link.on_flit.append(on_flit)
    for number, line in enumerate(lines):
        env.write(awid=number, addr=line, length=1)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU writes")

    for index, line in enumerate(lines):
        snoops = flits.messages("snp", OP_SNP_INV, line)
        responses = flits.messages("srsp", OP_SNP_RSP, line)
        if not snoops or not responses:
            env.error(f"line {line:#x}: no snoop or no snoop-response seen")
            continue
        if not responses[0][1].pending:
            env.error(f"line {line:#x}: snoop before the grant was answered RETURNED, PENDING expected")
        if responses[0][0] - snoops[0][0] > SNOOP_LIMIT:
            env.error(f"line {line:#x}: snoop answered after {responses[0][0] - snoops[0][0]} cycles")
        writes = [record for record in env.home.log if record.line == line]
        if [record.agent for record in writes] != [0]:
            env.error(f"line {line:#x}: home write order {[r.agent for r in writes]}, bridge first expected")
        data = bytes(cpus[index].cache[line].data)
        if data[40:48] != bytes([0xC0 | index]) * 8:
            env.error(f"line {line:#x}: CPU bytes lost")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def steal_behind_older_write(dut):
    """Line B is owned behind line A of the same ID; a CPU takes B and the bridge fetches it again."""
    env = X1Env(dut, seed=72, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env)
    cpu = env.add_cpu(2)
    line_a = 0x41_0000
    line_b = 0x41_2000
    env.home.delay_next(OP_GRANT, line_a, 400)
    stolen = []

    def on_flit(cycle, channel, what):
        if channel == "rsp" and what.op == OP_GRANT and what.line == line_b and not stolen:
            stolen.append(cycle)
            cpu.write(line_b + 60, b"\x5a\x5b\x5c\x5d")

    env.fabric.link.on_flit.append(on_flit)
    env.write(awid=9, addr=line_a, length=2)
    env.write(awid=9, addr=line_b, length=1, strobes=[0x0000FFFF])
    await env.wait_all(timeout_cycles=4000)
    await env.fabric.wait_for(cpu.idle, 5000, "CPU write")
    cpu.writeback(line_b)
    await env.fabric.wait_for(cpu.idle, 5000, "CPU write-back")

    responses = flits.messages("srsp", OP_SNP_RSP, line_b)
    if not responses or responses[0][1].pending:
        env.error("snoop on line B, owned behind line A, was not answered RETURNED")
    requests = flits.messages("req", OP_GET_OWN, line_b)
    if len(requests) < 2:
        env.error(f"line B was requested {len(requests)} times, a second get-ownership expected")
    if len(requests) > RETRY_MAX + 1:
        env.error(f"line B was requested {len(requests)} times, more than RETRY_MAX + 1")
    order = write_line_order(env, [line_a, line_b])
    if order != [line_a, line_b]:
        env.error(f"write-lines reached the home as {[hex(line) for line in order]}, A then B expected")
    home_b = env.home.read_line(line_b)
    if home_b[60:64] != b"\x5a\x5b\x5c\x5d":
        env.error("CPU bytes of line B lost")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_response_time_and_retry_bound(dut):
    """CPUs hammer the lines of a one-ID write stream; every snoop is answered within the limit."""
    env = X1Env(dut, seed=73, backpressure=0.2, gaps=0.1)
    await env.start()
    flits = FlitLog(env)
    rng = random.Random(73)
    cpus = [env.add_cpu(agent) for agent in (3, 4, 5)]
    shared = [0x42_0000 + 64 * line for line in range(8)]
    for _ in range(60):
        cpu = rng.choice(cpus)
        line = rng.choice(shared)
        if rng.random() < 0.5:
            cpu.write(line + 32 + rng.randrange(4) * 8, env.random_bytes(8))
        else:
            cpu.read(line)
        if rng.random() < 0.3:
            cpu.writeback(line)
    for _ in range(64):
        env.write(awid=5, addr=rng.choice(shared), length=1, strobes=[0xFFFFFFFF])
    await env.wait_all(timeout_cycles=40000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")

    # Snoop to response, bounded whenever an SRSP credit was held
    snoops = flits.messages("snp", OP_SNP_INV)
    responses = {}
    for cycle, msg in flits.messages("srsp", OP_SNP_RSP):
        responses.setdefault(msg.txn, []).append(cycle)
    late = []
    for cycle, msg in snoops:
        answers = [when for when in responses.get(msg.txn, []) if when > cycle]
        if not answers:
            env.error(f"snoop tag {msg.txn} for {msg.addr:#x} at cycle {cycle} never answered")
            continue
        if answers[0] - cycle > SNOOP_LIMIT and flits.srsp_credit[(msg.txn, cycle)]:
            late.append((cycle, answers[0] - cycle))
    if late:
        env.error(f"{len(late)} of {len(snoops)} snoops answered after more than {SNOOP_LIMIT} cycles "
                  f"with an SRSP credit held, first (cycle, delay): {late[:4]}")

    # Retry bound per written line: grants per write-line
    grants = len(flits.messages("rsp", OP_GRANT))
    write_lines = len(flits.messages("req", OP_WR_LINE))
    releases = len(flits.messages("req", OP_RELEASE))
    env.log.info("snoops %d, grants %d, write-lines %d, releases %d", len(snoops), grants, write_lines,
                 releases)
    if grants > (RETRY_MAX + 1) * write_lines:
        env.error(f"{grants} grants for {write_lines} write-lines exceeds the retry bound")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def credit_starvation(dut):
    """Smallest pools that still let a line commit, with random stalls of every credit return."""
    options = dict(req_credits=2, dato_credits=2, srsp_credits=1, crd_stall=0.5)
    env = X1Env(dut, seed=74, home_options=options)
    await env.start()
    rng = random.Random(74)
    cpu = env.add_cpu(6)
    for number in range(40):
        line = 0x43_0000 + 64 * rng.randrange(16)
        if number % 3 == 0:
            cpu.write(line + 48, env.random_bytes(16))
        if rng.random() < 0.6:
            env.write(awid=rng.randrange(4), addr=line, length=1, strobes=[0xFFFFFFFF])
        else:
            env.read(arid=rng.randrange(8), addr=line, length=2, check_data=False)
    await env.wait_all(timeout_cycles=60000)
    await env.fabric.wait_for(cpu.idle, 20000, "CPU program")
    held = env.fabric.link.held
    if any(count > options[name] for name, count in (("req_credits", held["acq"]), ("req_credits", held["rel"]),
                                                     ("dato_credits", held["dato"]),
                                                     ("srsp_credits", held["srsp"]))):
        env.error(f"bridge holds more credits than granted: {held}")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def home_error_status(dut):
    """Grant, write-ack and read data with error status each end in SLVERR and a logged fault."""
    env = X1Env(dut, seed=75, backpressure=0, gaps=0)
    await env.start()

    # Grant with error: the burst fails and its per-ID domain is marked failed
    line = 0x44_0000
    env.home.fail_next(OP_GRANT, line)
    handle = env.write(awid=11, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    env.expect_fault(bm.FC_GRANT_ERR)
    await handle.wait()
    await env.clear_failed_domains([11])
    env.model.clear_failed([11])

    # Write-ack with error: the line left the bridge, so only its own burst fails
    line = 0x44_1000
    env.home.fail_next(OP_WR_ACK, line)
    handle = env.write(awid=12, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    env.expect_fault(bm.FC_WACK_ERR)
    await handle.wait()
    later = env.write(awid=12, addr=line + 0x40, length=2)
    await later.wait()

    # Read data with error: RRESP SLVERR on that piece
    line = 0x44_2000
    env.home.fail_next(OP_RD_DATA, line)
    read = env.read(arid=13, addr=line, length=2)
    read.allowed_resp = {bm.SLVERR}
    read.check_data = False
    await read.wait()
    if set(read.rresp) != {bm.SLVERR}:
        env.error(f"read data with err answered {read.rresp}, SLVERR expected")

    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fabric_link_drop(dut):
    """The fabric drops its acknowledge with writes in flight: link fault, flush, link again."""
    env = X1Env(dut, seed=76, backpressure=0, gaps=0)
    await env.start()
    handles = [env.write(awid=number % 8, addr=0x45_0000 + 0x40 * number, length=2)
               for number in range(48)]
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] > 20, 5000, "traffic on REQ")
    env.log.info("fabric drops the link acknowledge at cycle %d", env.fabric.now())
    env.fabric.link_reset()
    env.expect_fault(24)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    for handle in handles:
        await handle.wait()
    await env.fabric.link_up(timeout_cycles=5000)
    await ClockCycles(dut.clk, 200)
    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"bridge owns {len(owned)} lines after the link came back")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages reached the home")
    await env.finish(check_status=False)


async def forced_end_after_header_flip(dut, seed, channel, code, bit):
    """A flipped inbound header is dropped: fatal fault, flush, link cycled so the home applies H8."""
    env = X1Env(dut, seed=seed, backpressure=0, gaps=0)
    await env.start()
    cpu = env.add_cpu(7)
    line = 0x46_0000
    if channel == "rsp":
        flip = env.fabric.inject_flip("rsp", bit, match=lambda msg: msg.op == OP_GRANT and msg.line == line)
    elif channel == "snp":
        flip = env.fabric.inject_flip("snp", bit, match=lambda msg: msg.line == line)
    else:
        flip = env.fabric.inject_flip("dati", bit, match=lambda msg: msg.line == line, beat=0)

    # Traffic that needs the flipped message, plus lines that complete normally
    handles = []
    if channel == "dati":
        read = env.read(arid=2, addr=line, length=2, check_data=False)
        read.allowed_resp = {bm.OKAY, bm.SLVERR}
    else:
        handles.append(env.write(awid=1, addr=line, length=2))
        if channel == "snp":
            def steal(cycle, seen_channel, what):
                if seen_channel == "req" and what.op == OP_GET_OWN and what.line == line:
                    cpu.write(line + 8, b"\x77" * 8)
            env.fabric.link.on_flit.append(steal)
    for number in range(8):
        handles.append(env.write(awid=2 + number, addr=0x46_1000 + 0x40 * number, length=2))
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []

    await env.fabric.wait_for(lambda: flip["done"] is not None, 5000, f"the flipped {channel} flit")
    env.log.info("flipped bit %d of a %s flit in cycle %d", bit, channel, flip["done"])
    env.expect_fault(code, flip["done"])
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    downs = env.fabric.link.counts["link_down"]
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > downs, 6000,
                              "the bridge cycling its link request")
    await env.fabric.link_up(timeout_cycles=2000)
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(cpu.idle, 2000, "the CPU request behind the lost message")

    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"bridge owns {len(owned)} lines after its link came back")
    if env.home.pending(0)["snoops"]:
        env.error("home still waits for a snoop-response from the bridge")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} does not show a forced end")

    # Resume is refused after a forced end, so only a reset brings the bridge back
    await env.reg_write(bm.REG_CMD, bm.CMD_RESUME)
    await ClockCycles(dut.clk, 20)
    state = await env.reg_read(bm.REG_STATE)
    if state & 3 != bm.STATE_SAFE:
        env.error(f"resume after a forced end left STATE {state:#x}")
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    env.write(awid=3, addr=0x46_2000, length=2)
    env.read(arid=3, addr=0x46_2000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rsp_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 77, "rsp", 10, 8)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 78, "snp", 9, 17)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dati_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 79, "dati", 11, 288)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_parks_outstanding_get_ownership(dut):
    """Grants held back past the flush limit: trackers park, late grants are released."""
    env = X1Env(dut, seed=80, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env)
    held = [0x47_0000 + 0x1000 * number for number in range(8)]
    for line in held:
        env.home.delay_next(OP_GRANT, line, 3000)
    parked = [env.write(awid=number, addr=line, length=2) for number, line in enumerate(held)]
    for handle in parked:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    done = [env.write(awid=20 + number, addr=0x47_8000 + 0x40 * number, length=2) for number in range(8)]
    for handle in done:
        await handle.wait()
    await ClockCycles(dut.clk, 100)

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=4000)
    took = env.fabric.now() - start
    env.log.info("flush completed in %d cycles", took)
    if took > 4000:
        env.error(f"flush took {took} cycles, the limit is 4,000")
    for handle in parked:
        await handle.wait()

    # Late grants come back as releases, unless the bridge cycled its link and H8 dropped them
    await env.fabric.wait_for(lambda: not env.home.deferred and env.home.idle(0), 6000, "the held grants")
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the late grants")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages at the home")
    cycled = env.fabric.link.counts["link_down"] > 0
    released = [msg.line for _, msg in flits.messages("req", OP_RELEASE) if msg.line in held]
    env.log.info("link cycled %s, held lines released %d", cycled, len(released))
    if not cycled and sorted(released) != held:
        env.error(f"late grants of {len(held)} parked lines released {len(released)} times")

    # STATE[3] tells whether resume is refused, and a link cycle follows only a forced end
    state = await env.reg_read(bm.REG_STATE)
    forced = bool((state >> 3) & 1)
    if cycled and not forced:
        env.error(f"bridge cycled its link after the flush but STATE {state:#x} shows no forced end")
    await env.clear_fault_status()
    await env.reg_write(bm.REG_CMD, bm.CMD_RESUME)
    await ClockCycles(dut.clk, 20)
    after = await env.reg_read(bm.REG_STATE)
    if forced and after & 3 != bm.STATE_SAFE:
        env.error(f"resume accepted after a forced end, STATE {after:#x}")
    if not forced and after & 3 != bm.STATE_RUN:
        env.error(f"resume refused with no fatal fault and no forced end, STATE {after:#x}")
    if after & 3 == bm.STATE_RUN:
        env.model.resume()
        again = env.write(awid=30, addr=held[0], length=2)
        await again.wait()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def random_coherent_soak(dut):
    """DMA and four CPUs on shared lines with jittered grants, snoops and read data."""
    env = X1Env(dut, seed=81, backpressure=0.3, gaps=0.2,
                home_options=dict(jitter=40, crd_stall=0.2), fabric_options=dict(dati_shuffle=True))
    await env.start()
    rng = random.Random(81)
    cpus = [env.add_cpu(agent) for agent in (1, 2, 3, 4)]
    dma_lines = [0x48_0000 + 64 * line for line in range(16)]
    shared = [0x49_0000 + 64 * line for line in range(8)]
    quiet = [0x4A_0000 + 64 * line for line in range(16)]
    last = {}

    for _ in range(300):
        draw = rng.random()
        if draw < 0.35:
            cpu = rng.choice(cpus)
            line = rng.choice(shared)
            data = env.random_bytes(8)
            cpu.write(line + 32 + 8 * (cpu.agent - 1), data)
            last[(line, cpu.agent)] = data
        elif draw < 0.5:
            rng.choice(cpus).read(rng.choice(dma_lines + shared))
        elif draw < 0.6:
            rng.choice(cpus).writeback(rng.choice(shared))
        elif draw < 0.85:
            awid = rng.randrange(8)
            if rng.random() < 0.5:
                env.write(awid=awid, addr=rng.choice(dma_lines), length=2)
            else:
                env.write(awid=awid, addr=rng.choice(shared), length=2, strobes=[0xFFFFFFFF, 0])
        else:
            env.read(arid=rng.randrange(8), addr=rng.choice(quiet), length=2)
    await env.wait_all(timeout_cycles=60000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 40000, "CPU programs")
    for cpu in cpus:
        for line in shared:
            cpu.writeback(line)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU write-backs")
    await env.fabric.wait_idle()

    for (line, agent), data in sorted(last.items()):
        offset = 32 + 8 * (agent - 1)
        seen = env.home.read_line(line)[offset:offset + 8]
        if seen != data:
            env.error(f"line {line:#x}: bytes of CPU {agent} lost at the home")
    env.log.info("home stats %s, stale %d", env.home.stats, env.home.stale)
    env.check_memory()
    await env.finish()


async def forced_end_after_egress_flip(dut, seed, point, channel, code):
    """An injected flip in an outbound header leaves with bad parity and forces an end."""
    env = X1Env(dut, seed=seed, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env)
    cpu = env.add_cpu(8)
    line = 0x4B_0000
    for number in range(4):
        env.write(awid=number, addr=0x4B_1000 + 0x40 * number, length=2)
    await env.wait_all()

    # Bit 8 is bit 0 of the txn byte, so the flip lands in a header byte
    env.fabric.expect_bad_parity(channel, 1)
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (8 << 8) | point)
    handles = [env.write(awid=9, addr=line, length=2)]
    if channel == "srsp":
        def steal(cycle, seen_channel, what):
            if seen_channel == "req" and what.op == OP_GET_OWN and what.line == line:
                cpu.write(line + 8, b"\x66" * 8)
        env.fabric.link.on_flit.append(steal)
    for number in range(4):
        handles.append(env.write(awid=10 + number, addr=0x4B_2000 + 0x40 * number, length=2))
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []
    await env.fabric.wait_for(lambda: env.fabric.link.bad_parity_allowed[channel] == 0, 5000,
                              f"the flipped {channel} flit")
    flipped = [cycle for cycle, seen, _ in flits.flits if seen == channel][-1]
    env.log.info("flipped %s flit on the pins in cycle %d", channel, flipped)
    env.expect_fault(code, flipped)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > 0, 6000,
                              "the bridge cycling its link request")
    await env.fabric.link_up(timeout_cycles=2000)
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(cpu.idle, 2000, "the CPU request")
    if env.home.owned_lines(0) or env.home.pending(0)["snoops"]:
        env.error("bridge still owns lines or owes snoop-responses after its link came back")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} does not show a forced end")
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    env.write(awid=3, addr=0x4B_3000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def req_egress_parity_forces_an_end(dut):
    await forced_end_after_egress_flip(dut, 82, 6, "req", 12)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def srsp_egress_parity_forces_an_end(dut):
    await forced_end_after_egress_flip(dut, 83, 8, "srsp", 15)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_drop_with_write_ack_outstanding(dut):
    """The fabric drops its acknowledge just after a write-line left, so the write-line is lost."""
    env = X1Env(dut, seed=84, backpressure=0, gaps=0)
    await env.start()
    line = 0x4C_0000
    dropped = []

    def drop(cycle, channel, what):
        if channel == "req" and what.op == OP_WR_LINE and what.line == line and not dropped:
            dropped.append(cycle)
            env.fabric.link_reset()

    env.fabric.link.on_flit.append(drop)
    handle = env.write(awid=1, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    await env.fabric.wait_for(lambda: dropped, 2000, "the write-line")
    env.log.info("write-line on the pins in cycle %d, acknowledge dropped", dropped[0])
    env.expect_fault(24, dropped[0])
    env.fatal_expected = True
    env.checkers.strict_seq = False
    await handle.wait()
    await env.fabric.link_up(timeout_cycles=2000)
    await ClockCycles(dut.clk, 100)
    if env.home.log:
        env.error("the home applied a write-line that was in flight when the link went down")
    if env.home.owned_lines(0):
        env.error("bridge owns lines after its link came back")
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_between_data_beats(dut):
    """The bridge is reset between the two data beats of a write-line; the next write-lines pair."""
    env = X1Env(dut, seed=85, backpressure=0, gaps=0)
    await env.start()
    cut = []
    beats_at_drop = []

    def on_flit(cycle, channel, what):
        if channel == "dato" and what[1] == 0 and not cut and env.fabric.link.counts["dato"] > 6:
            cut.append(cycle)
            dut.rst_n.value = 0
        if channel == "link" and not what and not beats_at_drop:
            beats_at_drop.append(env.fabric.link.counts["dato"])

    env.fabric.link.on_flit.append(on_flit)
    for number in range(16):
        env.write(awid=number % 4, addr=0x4D_0000 + 0x40 * number, length=2)
    await env.fabric.wait_for(lambda: cut, 5000, "a first data beat")
    env.log.info("reset asserted after the first data beat in cycle %d", cut[0])
    await env.reset()
    if not beats_at_drop or beats_at_drop[0] % 2 != 1:
        env.error(f"the reset did not land between two data beats ({beats_at_drop} beats at the drop)")
    applied = len(env.home.log)
    for number in range(16):
        env.write(awid=number % 4, addr=0x4D_1000 + 0x40 * number, length=2)
    await env.wait_all()
    if len(env.home.log) != applied + 16:
        env.error(f"{len(env.home.log) - applied} write-lines after the reset, 16 expected")
    env.check_memory()
    await env.finish()
