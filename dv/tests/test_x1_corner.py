import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import X1Env, forget_refused_write_lines
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RELEASE, OP_SNP_INV, OP_SNP_RSP, OP_WR_ACK, OP_WR_LINE

LIMIT_US = 600
RETRY_MAX = 4
WRITE_ACK_LIMIT = 127
RELEASE_LIMIT = 16  # cycles from a snooped grant to its release, "ended at once"
FULL = (1 << 32) - 1


# HELPERS
def grant_issued(home, line, agent=0):
    """A grant for line is on its way to agent: held back, or queued toward the pins."""
    waiting = [msg for _, msg in home.ports[agent].outbox["rsp"]]
    waiting += [entry[3] for entry in home.deferred if entry[1] == agent]
    return any(msg.op == OP_GRANT and msg.line == line for msg in waiting)


async def watched(env, condition, cycles, what):
    """A time-out is recorded as an error, so the test goes on to its end checks."""
    try:
        await env.fabric.wait_for(condition, cycles, what)
        return True
    except AssertionError as failure:
        env.error(str(failure))
        return False


async def until_cycle(env, cycle):
    while env.fabric.now() < cycle:
        await RisingEdge(env.dut.clk)


def cycles_of(flits, channel, op, line, after=0):
    return [cycle for cycle, msg in flits.messages(channel, op, line) if cycle >= after]


def write_line_order(env, lines):
    return [record.line for record in env.home.log if record.agent == 0 and record.line in lines]


def check_bytes(env, line, offset, data, what):
    seen = env.home.read_line(line)[offset:offset + len(data)]
    if seen != bytes(data):
        env.error(f"{what}: home line {line:#x} bytes {offset}..{offset + len(data) - 1} are "
                  f"{seen.hex()}, expected {bytes(data).hex()}")


def check_lines_visible(env, handle, count, what):
    for line in handle.expect.lines[:count]:
        home = env.home.read_line(line.line)
        bad = [offset for offset in range(bm.LINE_BYTES)
               if (line.mask >> offset) & 1 and home[offset] != line.data[offset]]
        if bad:
            env.error(f"{what}: home line {line.line:#x} differs at bytes {bad[:8]}")


def never_written(env, lines, what):
    for record in env.home.log:
        if record.agent == 0 and record.line in lines and record.status == "applied":
            env.error(f"{what}: write-line to {record.line:#x} applied at cycle {record.cycle}")


async def cpus_idle(env, cpus, cycles=20000):
    await watched(env, lambda: all(cpu.idle() for cpu in cpus), cycles, "CPU programs")


async def drain_cpus(env, cpus, lines):
    """CPU write-backs of lines, waited for until the home has applied them."""
    for cpu in cpus:
        for line in lines:
            cpu.writeback(line)
    await cpus_idle(env, cpus, 5000)
    await env.fabric.wait_idle(timeout_cycles=5000)


def answers(flits, line):
    return [(cycle, msg.pending) for cycle, msg in flits.messages("srsp", OP_SNP_RSP, line)]


# MODEL FINDINGS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def m1_second_snoop_on_a_snooped_get_ownership(dut):
    """The newer tracker of a line is snooped twice: once caused by the older write, once in its grant's flight."""
    env = X1Env(dut, seed=301, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    first_cpu, second_cpu = env.add_cpu(1), env.add_cpu(2)
    line = 0x60_0000
    env.shared_lines.add(line)
    marks = {}
    second = []

    # The first grant starts a CPU store whose request meets the older write-line in flight
    def on_flit(cycle, channel, what):
        if channel == "rsp" and what.op == OP_GRANT and what.line == line and "grant" not in marks:
            marks["grant"] = cycle
            first_cpu.write(line + 48, b"\xa1" * 8)
        if channel == "req" and what.op == OP_WR_LINE and what.line == line and "line" not in marks:
            marks["line"] = cycle
            second.append(env.write(awid=3, addr=line, length=1, strobes=[0xFFFF]))

    env.fabric.link.on_flit.append(on_flit)
    first = env.write(awid=3, addr=line, length=2)
    await watched(env, lambda: second, 3000, "the older write-line")
    if not second:
        await env.finish()
        return
    await watched(env, lambda: len(flits.messages("req", OP_GET_OWN, line)) >= 2, 2000,
                  "the newer get-ownership")
    get_own = flits.messages("req", OP_GET_OWN, line)[1][0]

    # The newer grant is held back so that a second snoop overtakes it
    env.home.delay_next(OP_GRANT, line, 80)
    await watched(env, lambda: grant_issued(env.home, line), 3000, "the newer grant leaving the home")
    second_cpu.write(line + 56, b"\xb2" * 8)
    await first.wait()
    await second[0].wait()
    await cpus_idle(env, [first_cpu, second_cpu])
    await drain_cpus(env, [first_cpu, second_cpu], [line])

    grants = cycles_of(flits, "rsp", OP_GRANT, line, get_own)
    snoops = cycles_of(flits, "snp", OP_SNP_INV, line, get_own)
    before_grant = [cycle for cycle in snoops if grants and cycle < grants[0]]
    env.log.info("newer get-ownership at %d, snoops %s, grants %s, answers %s", get_own, snoops, grants,
                 answers(flits, line))
    if len(before_grant) < 2:
        env.error(f"scenario not reached: {len(before_grant)} snoops between the newer get-ownership "
                  f"and its grant, 2 wanted")
    for cycle, pending in answers(flits, line):
        if cycle > get_own and not pending:
            env.error(f"snoop answered RETURNED at cycle {cycle} on a tracker that never owned the line")
    if len(grants) > RETRY_MAX + 1:
        env.error(f"{len(grants)} grants for the newer write, more than RETRY_MAX + 1")
    check_bytes(env, line, 0, second[0].expect.lines[0].data[:16], "newer DMA write")
    check_bytes(env, line, 16, first.expect.lines[0].data[16:48], "older DMA write")
    check_bytes(env, line, 48, b"\xa1" * 8, "first CPU store")
    check_bytes(env, line, 56, b"\xb2" * 8, "second CPU store")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def m2_snoop_on_head_being_merged_into(dut):
    """An owned head that takes merges is snooped: PENDING, never given up, and the bound holds."""
    env = X1Env(dut, seed=302, backpressure=0, gaps=0)
    await env.start()
    await env.reg_write(bm.REG_RETRY_MAX, 1)
    flits = FlitLog(env.fabric)
    link = env.fabric.link
    cpu = env.add_cpu(3)
    line = 0x61_0000

    # Spend every DAT out credit and fill the bridge's DAT out queue behind them, so the head owns
    # its line but cannot be picked for commit
    await watched(env, lambda: link.held["dato"] == env.home.grants["dato"], 500, "the DAT out credits")
    link.withhold.add("dato")
    for number in range(env.home.grants["dato"] // 2 + 8):
        env.write(awid=9, addr=0x61_8000 + 64 * number, length=2)
    await watched(env, lambda: link.held["dato"] == 0, 3000, "every DAT out credit spent")
    await ClockCycles(dut.clk, 200)
    head = env.write(awid=4, addr=line, length=2, strobes=[FULL, 0])
    await watched(env, lambda: env.home.owner(line) == 0 and cycles_of(flits, "rsp", OP_GRANT, line), 2000,
                  "the head owning its line")

    # The snoop lands while a stream of narrow writes merges into the head
    cpu.write(line + 56, b"\xc3" * 8)
    await ClockCycles(dut.clk, 20)
    merges = [env.write(awid=4, addr=line + 32 + 4 * (number % 4), length=1, size=2)
              for number in range(24)]
    await watched(env, lambda: flits.messages("srsp", OP_SNP_RSP, line), 500, "the snoop-response")
    await ClockCycles(dut.clk, 40)
    link.withhold.clear()
    await head.wait()
    for handle in merges:
        await handle.wait()
    await cpus_idle(env, [cpu])

    answered = answers(flits, line)
    written = [msg.mask for _, msg in flits.messages("req", OP_WR_LINE, line)]
    env.log.info("answers for the head's line: %s, write-line masks %s", answered,
                 [f"{mask:#018x}" for mask in written])
    if not written or written[0] & 0xFFFF_0000_0000 == 0 or len(written) < 2:
        env.error("scenario not reached: the snoop did not land between merges into the head")
    if not answered or not answered[0][1]:
        env.error(f"owned head snooped while merged into answered {answered[:1]}, PENDING expected")
    releases = cycles_of(flits, "req", OP_RELEASE, line)
    first_line = cycles_of(flits, "req", OP_WR_LINE, line)
    if releases and (not first_line or releases[0] < first_line[0]):
        env.error(f"the head gave its line up at cycle {releases[0]} before writing it")
    first_tracker = [msg.txn for _, msg in flits.messages("req", OP_GET_OWN, line)]
    if first_tracker and first_tracker.count(first_tracker[0]) > 2:
        env.error(f"tracker {first_tracker[0]} requested the line {first_tracker.count(first_tracker[0])} "
                  f"times with RETRY_MAX 1")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def p1_merge_in_the_commit_select_cycle(dut):
    """A new write of a line lands at every offset around its owned tail tracker's commit."""
    env = X1Env(dut, seed=303, round_trip=20, credit_loop=20, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    merged = []
    for number, offset in enumerate(range(-10, 10)):
        line = 0x62_0000 + 0x1000 * number
        first = env.write(awid=5, addr=line, length=2, strobes=[FULL, 0xFFFF])
        late = env.write(awid=5, addr=line + 48, length=1, size=4, w_hold_after=0)
        await watched(env, lambda line=line: grant_issued(env.home, line), 500, "the grant")
        at_pins = env.fabric.now() + env.home.from_latency
        await until_cycle(env, at_pins + offset)
        env.release_w(late)
        await first.wait()
        await late.wait()
        for handle in (first, late):
            if handle.bresp != bm.OKAY:
                env.error(f"offset {offset}: {handle.expect.describe()} answered {handle.bresp}")
        merged.append(len(cycles_of(flits, "req", OP_WR_LINE, line)))
    env.log.info("write-lines per line by W offset from the grant: %s", merged)
    if 1 not in merged or 2 not in merged:
        env.error(f"the sweep did not cross the commit select: write-lines per offset {merged}")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def p2_snoop_while_a_line_commits_and_another_waits(dut):
    """Two writes merged in one tracker commit, a third waits behind it, a snoop arrives meanwhile."""
    env = X1Env(dut, seed=304, round_trip=20, credit_loop=20, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(4)
    near = []
    for offset in range(2, 18):
        line = 0x63_0000 + 0x1000 * offset
        env.write(awid=6, addr=line, length=1, size=4)
        env.write(awid=6, addr=line + 16, length=1, size=4)
        third = env.write(awid=6, addr=line + 32, length=1, size=4, w_hold_after=0)

        # Grant held 40 cycles; the third write arrives after commit select and the snoop sweeps the commit
        env.home.delay_next(OP_GRANT, line, 40)
        await watched(env, lambda line=line: grant_issued(env.home, line), 500, "the grant")
        issued = env.fabric.now()
        at_pins = issued + 40 + env.home.from_latency
        await until_cycle(env, at_pins - env.home.to_latency - env.home.snoop_latency + offset - 2)
        cpu.write(line + 56, bytes([offset]) * 8)
        await until_cycle(env, at_pins)
        env.release_w(third)
        await env.wait_all()
        await cpus_idle(env, [cpu], 3000)
        for cycle, pending in answers(flits, line):
            if not pending:
                env.error(f"offset {offset}: snoop at cycle {cycle} answered RETURNED with no tracker "
                          f"owning the line behind an older write")
        commit = cycles_of(flits, "req", OP_WR_LINE, line)
        snoops = cycles_of(flits, "snp", OP_SNP_INV, line)
        if len(commit) != 2:
            env.error(f"offset {offset}: {len(commit)} write-lines, the first two writes merged and the third "
                      f"behind them expected")
        if commit and snoops:
            near.append(snoops[0] - commit[0])
    env.log.info("snoop minus first write-line at the pins, per offset: %s", near)
    if not near:
        env.error("scenario not reached: no snoop on the committing lines")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def p3_grant_and_snoop_in_one_cycle(dut):
    """A tracker behind an older write gets its grant and a snoop at every offset between the two."""
    env = X1Env(dut, seed=305, round_trip=20, credit_loop=20, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(5)
    outcome = []
    for number, offset in enumerate(range(-6, 7)):
        older = 0x64_0000 + 0x1000 * number
        line = older + 0x800
        env.shared_lines.add(line)
        env.home.delay_next(OP_GRANT, older, 150)
        env.home.delay_next(OP_GRANT, line, 40)
        first = env.write(awid=7, addr=older, length=2)
        second = env.write(awid=7, addr=line, length=1, strobes=[0xFFFF])
        await watched(env, lambda line=line: grant_issued(env.home, line), 500, "the grant")
        at_pins = env.fabric.now() + 40 + env.home.from_latency
        await until_cycle(env, at_pins - env.home.to_latency - env.home.snoop_latency + offset - 1)
        cpu.write(line + 48, bytes([number]) * 8)
        await first.wait()
        await second.wait()
        await cpus_idle(env, [cpu], 3000)

        grant = cycles_of(flits, "rsp", OP_GRANT, line)[0]
        snoops = cycles_of(flits, "snp", OP_SNP_INV, line)
        answered = answers(flits, line)
        if not snoops or not answered:
            env.error(f"offset {offset}: no snoop or no answer on the line")
            continue
        pending = answered[0][1]
        outcome.append((snoops[0] - grant, "PENDING" if pending else "RETURNED"))
        if pending:
            # A grant after snoop-seen is ended at once with a release, the tracker not being head
            ends = cycles_of(flits, "req", OP_RELEASE, line) + cycles_of(flits, "req", OP_WR_LINE, line)
            ended = sorted(cycle for cycle in ends if cycle > grant)
            start = max(grant, answered[0][0])
            if not ended or ended[0] - start > RELEASE_LIMIT:
                env.error(f"offset {offset}: PENDING on a tracker behind an older write, then no release "
                          f"within {RELEASE_LIMIT} cycles of the grant (first end {ended[:1]}, from {start})")
        elif len(cycles_of(flits, "req", OP_GET_OWN, line)) < 2:
            env.error(f"offset {offset}: line given up but not requested again")
        order = write_line_order(env, [older, line])
        if order[:2] != [older, line]:
            env.error(f"offset {offset}: write-lines reached the home as {[hex(x) for x in order]}")
        check_bytes(env, line, 0, second.expect.lines[0].data[:16], f"offset {offset} newer write")
        check_bytes(env, line, 48, bytes([number]) * 8, f"offset {offset} CPU store")
    env.log.info("snoop minus grant at the pins, and the answer: %s", outcome)
    if len({answer for _, answer in outcome}) < 2:
        env.error(f"the sweep did not cross the grant: {outcome}")
    await drain_cpus(env, [cpu], sorted(env.shared_lines))
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def p6_four_writes_of_one_line_on_two_trackers(dut):
    """With 46 trackers held by slow grants, four writes of one line share the last two trackers."""
    env = X1Env(dut, seed=306, round_trip=20, credit_loop=20, backpressure=0, gaps=0,
                home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    held = [0x65_0000 + 0x40 * number for number in range(46)]
    for number, line in enumerate(held):
        env.home.delay_next(OP_GRANT, line, 2500)
        env.write(awid=10 + number, addr=line, length=2)
    await watched(env, lambda: len([1 for _, m in flits.messages("req", OP_GET_OWN) if m.line in held]) == 46,
                  1000, "46 trackers requesting")
    for offset in range(5):
        line = 0x66_0000 + 0x1000 * offset
        handles = [env.write(awid=2, addr=line + 16 * number, length=1, size=4,
                             w_hold_after=0 if number else None) for number in range(4)]
        await watched(env, lambda line=line: cycles_of(flits, "rsp", OP_GRANT, line), 500, "the first grant")
        grant = cycles_of(flits, "rsp", OP_GRANT, line)[0]
        for number, handle in enumerate(handles[1:]):
            await until_cycle(env, grant + offset + 2 * number)
            env.release_w(handle)
        start = env.fabric.now()
        done = await watched(env, lambda: all(h.bresp is not None for h in handles), 600,
                             f"four writes of line {line:#x} with two trackers")
        env.log.info("offset %d: four writes done %s, %d write-lines", offset,
                     f"after {env.fabric.now() - start} cycles" if done else "never",
                     len(cycles_of(flits, "req", OP_WR_LINE, line)))
        if not done:
            break
        for number, handle in enumerate(handles):
            check_bytes(env, line, 16 * number, handle.expect.lines[0].data[16 * number:16 * number + 16],
                        f"offset {offset} write {number}")
    early = [msg for _, msg in flits.messages("rsp", OP_GRANT) if msg.line in held]
    if early:
        env.error(f"{len(early)} held grants arrived before the four-write rounds ended")
    await env.wait_all(timeout_cycles=6000)
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def p4_snoop_while_the_only_free_tracker_is_reused(dut):
    """47 trackers wait on slow grants; the last one is freed and reused while a snoop for its old line runs."""
    env = X1Env(dut, seed=311, round_trip=20, credit_loop=20, backpressure=0, gaps=0,
                home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(8)
    held = [0x6C_0000 + 0x40 * number for number in range(47)]
    for number, line in enumerate(held):
        env.home.delay_next(OP_GRANT, line, 2500)
        env.write(awid=10 + number, addr=line, length=2)
    await watched(env, lambda: len([1 for _, m in flits.messages("req", OP_GET_OWN) if m.line in held]) == 47,
                  1000, "47 trackers requesting")
    lines = [0x6D_0000 + 0x1000 * number for number in range(10)]
    lag = None
    env.home.delay_next(OP_GRANT, lines[0], 40)
    env.write(awid=3, addr=lines[0], length=2, strobes=[FULL, 0x0FFFFFFF])
    for number, delay in enumerate([None] + list(range(8))):
        line = lines[number]
        await watched(env, lambda line=line: grant_issued(env.home, line), 500, "the grant")
        at_pins = env.fabric.now() + 40 + env.home.from_latency

        # The next line waits for the one free tracker, which this line frees at its commit
        env.home.delay_next(OP_GRANT, lines[number + 1], 40)
        env.write(awid=3, addr=lines[number + 1], length=2, strobes=[FULL, 0x0FFFFFFF])
        if delay is not None:
            await until_cycle(env, at_pins + lag + delay - env.home.to_latency - env.home.snoop_latency - 1)
            cpu.write(line + 60, bytes([0xe0 | number]) * 4)
        await watched(env, lambda line=line: cycles_of(flits, "req", OP_WR_LINE, line), 500, "the write-line")
        if delay is None:
            lag = cycles_of(flits, "req", OP_WR_LINE, line)[0] - cycles_of(flits, "rsp", OP_GRANT, line)[0]
    await env.fabric.wait_for(lambda: len(env.b_cycles) >= len(lines) - 1, 2000, "the chain of one tracker")
    await cpus_idle(env, [cpu], 3000)

    trackers = [next((msg.txn for _, msg in flits.messages("req", OP_GET_OWN, line)), None) for line in lines]
    env.log.info("trackers of the chain %s, commit %s cycles after the grant", trackers, lag)
    if len(set(trackers[:-1])) != 1:
        env.error(f"the chain used trackers {trackers[:-1]}, one reused tracker wanted")
    for line in lines[1:-1]:
        for cycle, pending in answers(flits, line):
            if not pending:
                env.error(f"snoop on {line:#x} at cycle {cycle} answered RETURNED after its write-line")
    extra = [(hex(msg.line), cycle) for cycle, msg in flits.messages("req", OP_RELEASE)]
    extra += [(hex(line), "second get-ownership") for line in lines if len(flits.messages("req", OP_GET_OWN, line)) > 1]
    if extra:
        env.error(f"a snoop acted on the reused tracker: {extra[:6]}")
    early = [msg for _, msg in flits.messages("rsp", OP_GRANT) if msg.line in held]
    if early:
        env.error(f"{len(early)} held grants arrived before the chain ended")
    await env.wait_all(timeout_cycles=6000)
    await drain_cpus(env, [cpu], lines)
    for number in range(1, 9):
        check_bytes(env, lines[number], 60, bytes([0xe0 | number]) * 4, f"line {number} CPU store")
    env.check_memory()
    await env.finish()


# SNOOPS AROUND A COMMIT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_just_after_write_line_left(dut):
    """The snoop reaches the bridge 0 to 8 cycles after the line's write-line left: PENDING."""
    env = X1Env(dut, seed=307, round_trip=20, credit_loop=20, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(6)
    lag = None
    seen = []
    for number, delay in enumerate([None] + list(range(9))):
        line = 0x67_0000 + 0x1000 * number
        env.home.delay_next(OP_GRANT, line, 40)
        handle = env.write(awid=8, addr=line, length=2, strobes=[FULL, 0x00FFFFFF])
        await watched(env, lambda line=line: grant_issued(env.home, line), 500, "the grant")
        at_pins = env.fabric.now() + 40 + env.home.from_latency
        if delay is not None:
            await until_cycle(env, at_pins + lag + delay - env.home.to_latency - env.home.snoop_latency - 1)
            cpu.write(line + 60, bytes([0xd0 | number]) * 4)
        await handle.wait()
        await cpus_idle(env, [cpu], 3000)
        sent = cycles_of(flits, "req", OP_WR_LINE, line)[0]
        grant = cycles_of(flits, "rsp", OP_GRANT, line)[0]
        if delay is None:
            lag = sent - grant
            continue
        snoops = cycles_of(flits, "snp", OP_SNP_INV, line)
        answered = answers(flits, line)
        if not snoops or not answered:
            env.error(f"delay {delay}: no snoop reached the bridge")
            continue
        seen.append(snoops[0] - sent)
        if not answered[0][1]:
            env.error(f"delay {delay}: snoop {snoops[0] - sent} cycles after the write-line answered RETURNED")
    env.log.info("commit %s cycles after the grant; snoops after the write-line at %s", lag, seen)
    if env.home.stale:
        env.error(f"{env.home.stale} stale write-lines at the home")
    await drain_cpus(env, [cpu], [0x67_0000 + 0x1000 * number for number in range(10)])
    for number in range(1, 10):
        check_bytes(env, 0x67_0000 + 0x1000 * number, 60, bytes([0xd0 | number]) * 4, f"line {number} CPU store")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpu_polls_flag_until_retry_bound(dut):
    """A CPU polls a flag owned behind a slow buffer line, stealing it until the retry bound is spent."""
    env = X1Env(dut, seed=308, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(7)
    buffer = 0x68_0000
    flag = 0x68_1000
    env.home.write_line(flag, bytes(64))
    payload = env.random_bytes(256)
    env.home.delay_next(OP_GRANT, buffer, 1200)
    env.write(awid=11, addr=buffer, length=8, data=payload)
    env.write(awid=11, addr=flag, length=1, size=0, data=b"\x01")
    await watched(env, lambda: cycles_of(flits, "rsp", OP_GRANT, flag), 1000, "the flag's grant")
    poll = cpu.poll(flag, lambda data: data[0] == 1, interval=8)
    reads = [cpu.read(buffer + 64 * number) for number in range(4)]
    await env.wait_all(timeout_cycles=6000)
    await cpus_idle(env, [cpu], 6000)

    requests = flits.messages("req", OP_GET_OWN, flag)
    returned = [cycle for cycle, pending in answers(flits, flag) if not pending]
    env.log.info("flag: %d get-ownerships, %d RETURNED, %d polls", len(requests), len(returned), poll.polls)
    if len(returned) != RETRY_MAX:
        env.error(f"flag given up {len(returned)} times, RETRY_MAX is {RETRY_MAX}")
    if len(requests) > RETRY_MAX + 1:
        env.error(f"flag requested {len(requests)} times, at most {RETRY_MAX + 1} allowed")
    seen = b"".join(op.result[:64] for op in reads if op.result is not None)
    if seen != payload:
        env.error("the CPU read a stale buffer after seeing the flag")
    order = write_line_order(env, [buffer + 64 * number for number in range(4)] + [flag])
    if order[-1:] != [flag] or len(order) != 5:
        env.error(f"write-lines reached the home as {[hex(x) for x in order]}, flag last expected")
    env.check_memory()
    await env.finish()


# WRITE-ACK LIMIT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def commit_stalls_at_127_write_acks(dut):
    """The home holds every write-ack back: commit stops at 127 write-lines, then resumes."""
    env = X1Env(dut, seed=309, round_trip=20, credit_loop=20, backpressure=0, gaps=0,
                home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    env.home.hold_write_acks()
    handles = [env.write(awid=number % 16, addr=0x69_0000 + 0x100 * number, length=8) for number in range(44)]

    def awaiting():
        return len(flits.messages("req", OP_WR_LINE)) - len(flits.messages("rsp", OP_WR_ACK))

    await watched(env, lambda: awaiting() >= WRITE_ACK_LIMIT, 3000, "127 write-lines awaiting write-ack")
    reached = env.fabric.now()
    await ClockCycles(dut.clk, 300)
    stalled = awaiting()
    owned = len(env.home.owned_lines(0))
    env.log.info("%d write-lines awaiting write-ack at cycle %d, %d after 300 more cycles, %d lines owned",
                 awaiting(), reached, stalled, owned)
    if stalled != WRITE_ACK_LIMIT:
        env.error(f"{stalled} write-lines await their write-ack with acks held, {WRITE_ACK_LIMIT} expected")
    if not owned:
        env.error("no line owned and waiting at the limit, so the stall was not exercised")

    # Acks go out one per cycle from here; commit resumes and nothing is lost
    env.home.release_write_acks()
    for handle in handles:
        await handle.wait()
    peak = 0
    count = 0
    events = sorted([(cycle, 1) for cycle, _ in flits.messages("req", OP_WR_LINE)] +
                    [(cycle, -1) for cycle, _ in flits.messages("rsp", OP_WR_ACK)])
    for _, step in events:
        count += step
        peak = max(peak, count)
    env.log.info("peak write-lines awaiting write-ack %d (limit %d)", peak, WRITE_ACK_LIMIT)
    if peak > WRITE_ACK_LIMIT:
        env.error(f"{peak} write-lines awaited their write-ack at once, the limit is {WRITE_ACK_LIMIT}")
    if len(env.home.log) != 44 * 4:
        env.error(f"{len(env.home.log)} write-lines at the home, {44 * 4} expected")
    env.check_memory()
    await env.finish()


# A FAULT IN MID-BURST, THEN A FLAG
MID_BURST = ["w_data", "w_strobe", "w_last", "write_buffer", "grant_error", "flush", "fatal_fault",
             "write_ack_error", "dat_out_data"]


async def fault_then_flag(dut, kind):
    """Lines 0 and 1 of a four-line burst are written; a fault hits line 2; the flag behind must wait."""
    env = X1Env(dut, seed=320 + MID_BURST.index(kind), backpressure=0, gaps=0)
    await env.start()
    awid = 12
    base = 0x6A_0000
    flag_line = 0x6A_8000
    lines = [base + 64 * number for number in range(4)]
    w_fault = kind.startswith("w_")
    extra = dict(w_par_beat=4, w_par=kind[2:]) if w_fault else {}
    if kind == "w_last":
        extra["w_par_beat"] = 7
    if kind == "grant_error":
        env.home.delay_next(OP_GRANT, lines[2], 150)
        env.home.fail_next(OP_GRANT, lines[2])
    data = env.write(awid=awid, addr=base, length=8, w_hold_after=4, **extra)
    await watched(env, lambda: len(env.home.log) >= 2, 2000, "lines 0 and 1 at the home")

    # The fault, then the rest of the burst and the flag
    refused = kind in ("write_buffer", "grant_error", "flush", "fatal_fault")
    if kind == "write_buffer":
        await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (5 << 8) | 11)
        env.expect_fault(bm.FC_WBUF_PAR)
    elif kind == "grant_error":
        env.expect_fault(bm.FC_GRANT_ERR)
    elif kind == "flush":
        await env.flush()
    elif kind == "fatal_fault":
        env.read(arid=40, addr=0x6B_0000, length=2, ar_ctl_par=(bm.CTL_ID,))
        await env.wait_state(bm.STATE_SAFE)
        env.relax_outstanding()
    if refused:
        data.expect.resp = {bm.SLVERR}
        data.expect.lines = data.expect.lines[:2]
        env.model.failed.add(awid)
        env.error_domains.add(awid)
    env.release_w(data)
    flag = env.write(awid=awid, addr=flag_line, length=1, size=0, data=b"\x01")
    if refused:
        flag.expect.resp = {bm.SLVERR}
    await data.wait()
    await flag.wait()
    await env.wait_all()

    check_lines_visible(env, data, 2, f"{kind}: lines written before the fault")
    lost = lines[len(data.expect.lines):]
    applied = {record.line for record in env.home.log if record.status == "applied"}
    never_written(env, set(lost) | {flag_line}, f"{kind}: a line of the failed domain")
    if flag_line in applied and not set(lost) <= applied:
        env.error(f"{kind}: the flag became visible while lines "
                  f"{[hex(line) for line in lost if line not in applied]} of the burst before it were not written")
    env.log.info("%s: data BRESP %s, flag BRESP %s, lines applied %s", kind, data.bresp, flag.bresp,
                 sorted(hex(line) for line in applied))
    if kind in ("flush", "fatal_fault"):
        await env.finish(check_status=kind == "flush")
        return
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_data_parity_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "w_data")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_strobe_parity_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "w_strobe")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_last_parity_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "w_last")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_buffer_parity_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "write_buffer")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_error_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "grant_error")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "flush")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fatal_fault_in_mid_burst_then_flag(dut):
    await fault_then_flag(dut, "fatal_fault")


# A WRITE-LINE REFUSED AT THE HOME IN MID-BURST, THEN A FLAG
async def refused_line_then_flag(dut, kind):
    """The home refuses line 2 of a four-line burst after lines 0 and 1 were applied.

    Under H11 it refuses every later write-line of the domain until the link goes down, so the flag
    and a later burst end SLVERR, another ID goes on, a flush alone changes nothing, and after the
    link restart at reset the domain writes again.
    """
    env = X1Env(dut, seed=320 + MID_BURST.index(kind), backpressure=0, gaps=0)
    await env.start()
    awid = 12
    other_id = 13
    base = 0x6A_0000
    flag_line = 0x6A_8000
    lines = [base + 64 * number for number in range(4)]
    if kind == "write_ack_error":
        env.home.fail_next(OP_WR_ACK, lines[2])
    else:
        # The poisoned write-line matches no AXI write, so its sequence number is not counted
        env.checkers.strict_seq = False
    data = env.write(awid=awid, addr=base, length=8, w_hold_after=4)
    await watched(env, lambda: len(env.home.log) >= 2, 2000, "lines 0 and 1 at the home")
    if kind == "dat_out_data":
        await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (5 << 8) | 7)
        env.expect_fault(14)
        env.fabric.expect_bad_parity("dato", 1)
    env.expect_fault(bm.FC_WACK_ERR)

    # The rest of the burst, the flag and a later burst of the domain, then another ID
    env.release_w(data)
    flag = env.write(awid=awid, addr=flag_line, length=1, size=0, data=b"\x01")
    later = env.write(awid=awid, addr=base + 0x1000, length=4)
    other = env.write(awid=other_id, addr=base + 0x2000, length=4)
    other_flag = env.write(awid=other_id, addr=flag_line + 0x40, length=1, size=0, data=b"\x01")
    data.expect.resp = {bm.SLVERR}
    data.expect.lines = data.expect.lines[:2]
    refused = {lines[3], flag_line}
    for handle in (flag, later):
        handle.expect.resp = {bm.SLVERR}
        refused |= {line.line for line in handle.expect.lines}
        handle.expect.lines = []
    await env.wait_all()
    if kind == "dat_out_data":
        forget_refused_write_lines(env)

    check_lines_visible(env, data, 2, f"{kind}: lines written before the refused line")
    never_written(env, refused | {lines[2]}, f"{kind}: a line of the refused domain")
    statuses = sorted(record.status for record in env.home.log if record.line in refused)
    if statuses != ["refused"] * len(refused):
        env.error(f"{kind}: the home handled the later lines of the domain as {statuses}, "
                  f"{len(refused)} refused write-lines expected")
    check_lines_visible(env, other, 2, f"{kind}: another ID")
    check_bytes(env, flag_line + 0x40, 0, b"\x01", f"{kind}: flag of another ID")
    if env.home.refused_domains() != [awid]:
        env.error(f"{kind}: the home refuses domains {env.home.refused_domains()}, [{awid}] expected")
    failed = await env.reg_read(bm.REG_DOM_FAILED_LO)
    if failed:
        env.error(f"{kind}: DOM_FAILED_LO {failed:#x}, a write-ack with error status fails no domain")
    env.log.info("%s: BRESP data %s, flag %s, later %s, other ID %s and %s", kind, data.bresp, flag.bresp,
                 later.bresp, other.bresp, other_flag.bresp)

    # A flush and resume keep the link up, so the domain stays refused
    await env.flush()
    await env.wait_all()
    await env.resume()
    retry = env.write(awid=awid, addr=base + 0x3000, length=2)
    retry.expect.resp = {bm.SLVERR}
    retry_lines = {line.line for line in retry.expect.lines}
    retry.expect.lines = []
    await env.wait_all()
    never_written(env, retry_lines, f"{kind}: a write of the domain after flush and resume")

    # The reset takes the link down, and the domain writes again
    downs = env.fabric.link.counts["link_down"]
    await env.reset()
    env.status_base = len(env.expected_faults)
    if env.fabric.link.counts["link_down"] == downs:
        env.error(f"{kind}: the link did not go down at reset")
    if env.home.refused_domains():
        env.error(f"{kind}: the home still refuses domains {env.home.refused_domains()} after the link restart")
    start = len(env.home.log)
    again = env.write(awid=awid, addr=base, length=8)
    again_flag = env.write(awid=awid, addr=flag_line, length=1, size=0, data=b"\x02")
    await env.wait_all()
    check_lines_visible(env, again, 4, f"{kind}: the domain after the link restart")
    check_bytes(env, flag_line, 0, b"\x02", f"{kind}: flag after the link restart")
    order = [record.line for record in env.home.log[start:] if record.agent == 0]
    if order != lines + [flag_line]:
        env.error(f"{kind}: write-lines after the link restart reached the home as {[hex(x) for x in order]}")
    env.log.info("%s: after the link restart BRESP %s and %s", kind, again.bresp, again_flag.bresp)
    if kind == "dat_out_data":
        forget_refused_write_lines(env)
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_ack_error_in_mid_burst_then_flag(dut):
    await refused_line_then_flag(dut, "write_ack_error")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dat_out_data_parity_in_mid_burst_then_flag(dut):
    await refused_line_then_flag(dut, "dat_out_data")
