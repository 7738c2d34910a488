import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RD_DATA, OP_RELEASE, OP_SNP_INV, OP_SNP_RSP, OP_WR_ACK, OP_WR_LINE

LIMIT_US = 800
SNOOP_LIMIT = 6
RETRY_MAX = 4


def write_line_order(env, lines):
    return [record.line for record in env.home.log if record.agent == 0 and record.line in lines]


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_overtakes_grant(dut):
    """A CPU request reaches the home just after the bridge's grant left, so SNP beats RSP."""
    env = X1Env(dut, seed=71, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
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
    flits = FlitLog(env.fabric)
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
    flits = FlitLog(env.fabric)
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
    options = dict(req_credits=4, rel_credits=1, dato_credits=2, srsp_credits=1, crd_stall=0.5)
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
    if any(count > options[name] for name, count in (("req_credits", held["acq"]), ("rel_credits", held["rel"]),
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

    # Write-ack with error: the domain is not failed, but the home refuses its later lines (H11)
    line = 0x44_1000
    env.home.fail_next(OP_WR_ACK, line)
    handle = env.write(awid=12, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    env.expect_fault(bm.FC_WACK_ERR)
    await handle.wait()
    later = env.write(awid=12, addr=line + 0x40, length=2)
    later.expect.resp = {bm.SLVERR}
    later.expect.lines = []
    await later.wait()
    statuses = [record.status for record in env.home.log if record.line == line + 0x40]
    if statuses != ["refused"]:
        env.error(f"the write-line behind the write-ack error was {statuses} at the home, refused expected")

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


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def retry_bound_under_repeated_steals(dut):
    """Every grant of a line held behind an older write is stolen; the retry bound still holds."""
    retry_max = 2
    env = X1Env(dut, seed=90, backpressure=0, gaps=0)
    await env.start()
    await env.reg_write(bm.REG_RETRY_MAX, retry_max)
    flits = FlitLog(env.fabric)
    cpus = [env.add_cpu(agent) for agent in (9, 10)]
    line_a = 0x4F_0000
    line_b = 0x4F_2000
    env.home.delay_next(OP_GRANT, line_a, 800)
    steals = []

    def on_flit(cycle, channel, what):
        if channel == "rsp" and what.op == OP_GRANT and what.line == line_b:
            cpu = cpus[len(steals) % 2]
            steals.append(cycle)
            cpu.write(line_b + 56 + 4 * (len(steals) % 2), bytes([len(steals)]) * 4)

    env.fabric.link.on_flit.append(on_flit)
    env.write(awid=6, addr=line_a, length=2)
    env.write(awid=6, addr=line_b, length=2, strobes=[0xFFFFFFFF, 0x0000FFFF])
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU writes")

    requests = flits.messages("req", OP_GET_OWN, line_b)
    returned = [msg for _, msg in flits.messages("srsp", OP_SNP_RSP, line_b) if not msg.pending]
    env.log.info("line B: %d get-ownerships, %d grants stolen, %d RETURNED", len(requests), len(steals),
                 len(returned))
    if len(returned) != retry_max:
        env.error(f"line B was given up {len(returned)} times, RETRY_MAX is {retry_max}")
    if len(requests) > retry_max + 1:
        env.error(f"line B was requested {len(requests)} times, at most {retry_max + 1} allowed")
    order = write_line_order(env, [line_a, line_b])
    if order != [line_a, line_b]:
        env.error(f"write-lines reached the home as {[hex(line) for line in order]}, A then B expected")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_once_sees_a_dirty_cpu_line(dut):
    """A DMA read of lines a CPU holds dirty returns the CPU's bytes, fetched by the home's snoop."""
    env = X1Env(dut, seed=96, backpressure=0.2, gaps=0.1)
    await env.start()
    cpu = env.add_cpu(3)
    lines = [0x5A_0000 + 0x40 * number for number in range(6)]
    written = {}
    for line in lines:
        data = env.random_bytes(16)
        cpu.write(line + 8, data)
        written[line] = data
    await env.fabric.wait_for(cpu.idle, 3000, "CPU stores")
    expected = {}
    for line in lines:
        image = bytearray(env.home.read_line(line))
        image[8:24] = written[line]
        expected[line] = bytes(image)

    reads = [env.read(arid=number, addr=line, length=2, check_data=False) for number, line in enumerate(lines)]
    for read in reads:
        await read.wait()
    for line, read in zip(lines, reads):
        seen = b"".join(value.to_bytes(32, "little") for value in read.rdata)
        if read.rresp != [bm.OKAY, bm.OKAY]:
            env.error(f"read of {line:#x} answered {read.rresp}")
        elif seen != expected[line]:
            env.error(f"read of {line:#x} does not return the bytes the CPU held dirty")
        if line in cpu.cache:
            env.error(f"CPU still caches {line:#x} after the read-once snooped it")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoops_answered_while_requests_starve(dut):
    """With every release-class credit spent, snoop-responses still leave within the limit."""
    env = X1Env(dut, seed=97, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    link = env.fabric.link
    cpus = [env.add_cpu(agent) for agent in range(1, 9)]
    await env.fabric.wait_for(lambda: link.held["rel"] == env.home.grants["rel"], 500, "the first credits")
    link.withhold.add("rel")
    lines = [0x59_0000 + 0x40 * number for number in range(48)]
    for number, line in enumerate(lines):
        env.write(awid=number % 8, addr=line, length=2)
    await env.fabric.wait_for(lambda: link.held["rel"] == 0, 3000, "the bridge spending every release credit")
    await ClockCycles(dut.clk, 150)
    owned = env.home.owned_lines(0)[:8]
    if len(owned) < 8:
        env.error(f"only {len(owned)} lines owned while release credits are withheld")
    start = len(flits.flits)
    for cpu, line in zip(cpus, owned):
        cpu.write(line + 48, bytes([cpu.agent]) * 4)
    await env.fabric.wait_for(lambda: len([f for f in flits.flits[start:] if f[1] == "srsp"]) >= len(owned),
                              500, "snoop-responses while the release class is starved")
    recent = flits.flits[start:]
    snoops = [(cycle, what) for cycle, channel, what in recent if channel == "snp"]
    answers = {what.txn: cycle for cycle, channel, what in recent if channel == "srsp"}
    for cycle, snoop in snoops:
        delay = answers.get(snoop.txn, cycle + 999) - cycle
        if delay > SNOOP_LIMIT and flits.srsp_credit[(snoop.txn, cycle)]:
            env.error(f"snoop for {snoop.addr:#x} answered after {delay} cycles with no release credit")
    if link.held["rel"]:
        env.error("the test did not starve the release class")
    link.withhold.clear()
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU writes")
    env.check_memory()
    await env.finish()
