import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import DATA_BYTES, Handshakes, X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RELEASE, OP_SNP_RSP, OP_WR_ACK, OP_WR_LINE

LIMIT_US = 1500
FULL = (1 << DATA_BYTES) - 1
RATE_FLOOR = 0.90  # of the W beats offered per cycle, as for full-line writes
WRITE_SLOTS = 96
RETRY_MAX = 4
FLUSH_LIMIT = 4000
APPLY_LIMIT = 2000


# HELPERS
async def watched(env, condition, cycles, what):
    """A time-out is recorded as an error, so the test goes on to its end checks."""
    try:
        await env.fabric.wait_for(condition, cycles, what)
        return True
    except AssertionError as failure:
        env.error(str(failure))
        return False


def chunk_write(env, awid, addr, count):
    """An INCR burst of full-width beats whose strobes cover exactly the bytes addr to addr + count - 1."""
    if addr // 4096 != (addr + count - 1) // 4096:
        raise ValueError("a burst stays inside one 4 KiB page")
    first = addr - addr % DATA_BYTES
    length = (addr + count - first + DATA_BYTES - 1) // DATA_BYTES
    strobes = []
    for beat in range(length):
        strobe = 0
        for lane in range(DATA_BYTES):
            byte = first + DATA_BYTES * beat + lane
            if addr <= byte < addr + count:
                strobe |= 1 << lane
        strobes.append(strobe)
    return env.write(awid=awid, addr=addr, length=length, strobes=strobes)


def write_line_groups(env):
    """Pieces that the checkers matched to each write-line, by the write-line's place in the home's log."""
    groups = {}
    for burst in env.checkers.bursts:
        for piece in burst.pieces:
            if piece.record is not None:
                groups.setdefault(piece.log_index, []).append(piece)
    return groups


def merge_counts(groups, lines=None):
    """Write-lines and the pieces of other bursts merged into them, over lines (all if None)."""
    chosen = [group for group in groups.values() if lines is None or group[0].line in lines]
    merged = sum(len({piece.burst.order for piece in group}) - 1 for group in chosen)
    return len(chosen), merged


def handles_by_aw(env):
    return {handle.aw_cycle: handle for handle in env.writes if handle.aw_cycle is not None}


def answers(flits, line):
    return [(cycle, msg.pending) for cycle, msg in flits.messages("srsp", OP_SNP_RSP, line)]


def never_applied(env, lines, what):
    for record in env.home.log:
        if record.agent == 0 and record.line in lines and record.status == "applied":
            env.error(f"{what}: write-line to {record.line:#x} applied at cycle {record.cycle}")


async def read_failed_domains(env):
    low = await env.reg_read(bm.REG_DOM_FAILED_LO)
    high = await env.reg_read(bm.REG_DOM_FAILED_HI)
    value = low | high << 32
    return {bit for bit in range(64) if (value >> bit) & 1}


async def cpus_idle(env, cpus, cycles=20000):
    await watched(env, lambda: all(cpu.idle() for cpu in cpus), cycles, "CPU programs")


async def drain_cpus(env, cpus, lines):
    for cpu in cpus:
        for line in lines:
            cpu.writeback(line)
    await cpus_idle(env, cpus, 5000)
    await env.fabric.wait_idle(timeout_cycles=5000)


# RATE THROUGH THE MERGE
# A burst holds its write burst slot from its first line to its B handshake, about 130 cycles at a
# 60-cycle round trip. The 96 slots then carry about 0.74 single-beat bursts per cycle, below the
# floor, so the 32-byte stream cannot pass while each burst keeps its own slot that long. The floor is
# asserted all the same. The log gives the mean AW-to-B time, which bounds the slot's hold from above
# because an AW can be taken well before its line is sent.
async def merge_rate(dut, shape):
    env = X1Env(dut, seed=601, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()
    handshakes = Handshakes(env)
    cocotb.start_soon(handshakes.run())
    base = 0x90_0000
    useful = []
    if shape == "32-byte writes":
        for number in range(600):
            env.write(awid=0, addr=base + 32 * number, length=1)
            useful.append(32)
    else:
        # 64 bytes from a 2-byte offset; the last burst of a page stops at the page end
        for number in range(300):
            addr = base + 64 * number + 2
            if (addr + 64) % 4096 < 64:
                env.write(awid=0, addr=addr, length=2)
                useful += [30, 32]
            else:
                env.write(awid=0, addr=addr, length=3, strobes=[FULL, FULL, 0x3])
                useful += [30, 32, 2]
    await env.wait_all(timeout_cycles=40000)

    cycles = handshakes.cycles["w"]
    skip = len(cycles) // 4
    window = cycles[-1] - cycles[skip] + 1
    beat_rate = (len(cycles) - skip) / window
    byte_rate = sum(useful[skip:]) / window / DATA_BYTES
    lifetimes = [handle.b_cycle - handle.aw_cycle for handle in env.writes]
    lifetime = sum(lifetimes) / len(lifetimes)
    write_lines, merged = merge_counts(write_line_groups(env))
    dut._log.info("%s: %.3f W beats per cycle and %.3f of %d bytes per cycle from W beat %d to the last "
                  "(floor %.2f W beats per cycle); %d write-lines, %d merges between bursts; mean AW to B "
                  "%.0f cycles, so %d slots carry at most %.2f bursts per cycle", shape, beat_rate, byte_rate,
                  DATA_BYTES, skip, RATE_FLOOR, write_lines, merged, lifetime, WRITE_SLOTS,
                  WRITE_SLOTS / lifetime)
    if merged < len(env.writes) // 3:
        env.error(f"situation not reached: only {merged} merges between bursts")
    if beat_rate < RATE_FLOOR:
        env.error(f"{shape}: {beat_rate:.3f} W beats per cycle after the transient "
                  f"({byte_rate:.3f} of {DATA_BYTES} bytes per cycle), floor {RATE_FLOOR}")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merge_rate_32_byte_writes(dut):
    """32-byte writes to consecutive addresses on one ID keep 90% of the offered W beats per cycle."""
    await merge_rate(dut, "32-byte writes")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merge_rate_offset_bursts(dut):
    """64-byte bursts at a 2-byte offset on one ID keep 90% of the offered W beats per cycle."""
    await merge_rate(dut, "2-byte offset bursts")


# MANY IDS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def interleaved_partial_streams(dut):
    """Sixteen IDs walk their own pages in pieces of 8 to 40 bytes, interleaved at random.

    Most merges then go into a tail tracker whose line was not the one written last. Checks the
    home image, the invariants and every B, and that such merges happened.
    """
    env = X1Env(dut, seed=602, round_trip=60)
    await env.start()
    rng = random.Random(602)
    ids = list(range(16))
    cursor = {awid: 0xA0_0000 + 0x1000 * awid for awid in ids}
    for _ in range(640):
        awid = rng.choice(ids)
        count = rng.choice((8, 16, 16, 24, 40))
        addr = cursor[awid]
        if addr % 4096 + count > 4096:
            addr -= addr % 4096
        chunk_write(env, awid, addr, count)
        cursor[awid] = addr + count
    await env.wait_all(timeout_cycles=60000)

    groups = write_line_groups(env)
    write_lines, merged = merge_counts(groups)
    interleaved = 0
    for group in groups.values():
        orders = sorted({piece.burst.order for piece in group})
        interleaved += sum(1 for older, newer in zip(orders, orders[1:]) if newer - older > 1)
    dut._log.info("%d bursts, %d write-lines, %d merges between bursts, %d of them with another ID's AW "
                  "in between", len(env.writes), write_lines, merged, interleaved)
    if interleaved < 100:
        env.error(f"situation not reached: {interleaved} merges behind another ID's AW, 100 wanted")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merge_soak_with_racing_reads(dut):
    """Eight IDs write short pieces into their own pages while reads of the same lines race them.

    Each read beat must show one whole state that its line held at the home since the AR, so the
    bytes of a merged write-line appear together or not at all.
    """
    env = X1Env(dut, seed=617, round_trip=60, home_options=dict(jitter=20))
    await env.start()
    rng = random.Random(617)
    pages = {awid: 0xDE_0000 + 0x1000 * awid for awid in range(8)}
    for _ in range(400):
        awid = rng.randrange(8)
        line = pages[awid] + 64 * rng.randrange(8)
        for _ in range(rng.randint(1, 3)):
            offset = 8 * rng.randrange(8)
            chunk_write(env, awid, line + offset, min(rng.choice((8, 16, 24)), 64 - offset))
        if rng.random() < 0.3:
            target = pages[rng.randrange(8)] + 64 * rng.randrange(8)
            env.read(arid=8 + rng.randrange(8), addr=target, length=2, racy=True)
    await env.wait_all(timeout_cycles=60000)

    write_lines, merged = merge_counts(write_line_groups(env))
    dut._log.info("%d writes, %d reads, %d write-lines, %d merges between bursts", len(env.writes),
                  len(env.reads), write_lines, merged)
    if merged < 100:
        env.error(f"situation not reached: only {merged} merges between bursts")
    env.check_memory()
    await env.finish()


# NARROW AND FIXED BEATS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def narrow_and_fixed_beats_merge(dut):
    """Narrow INCR, WRAP and FIXED bursts with random strobes, several to each line on one ID."""
    env = X1Env(dut, seed=603, round_trip=60)
    await env.start()
    rng = random.Random(603)
    base = 0xB8_0000
    for number in range(48):
        line = base + 64 * number
        for _ in range(rng.randint(3, 6)):
            while True:
                burst = rng.choice((bm.FIXED, bm.FIXED, bm.INCR, bm.WRAP))
                size = rng.randrange(5)
                width = 1 << size
                length = rng.choice((2, 4, 8)) if burst == bm.WRAP else rng.randint(1, 8)
                addr = line + rng.randrange(64)
                if burst == bm.WRAP:
                    addr -= addr % width
                span = width * (1 if burst == bm.FIXED else length)
                start = addr - addr % width
                if burst == bm.WRAP:
                    start = addr - addr % span
                if start + span <= line + 64 and bm.burst_is_legal(addr, length, size, burst, DATA_BYTES):
                    break
            strobes = [rng.getrandbits(DATA_BYTES) | (1 << rng.randrange(DATA_BYTES)) for _ in range(length)]
            env.write(awid=2, addr=addr, length=length, size=size, burst=burst, strobes=strobes)
    await env.wait_all(timeout_cycles=40000)

    write_lines, merged = merge_counts(write_line_groups(env))
    fixed = sum(1 for handle in env.writes if handle.expect.burst == bm.FIXED)
    dut._log.info("%d bursts (%d FIXED), %d write-lines, %d merges between bursts", len(env.writes), fixed,
                  write_lines, merged)
    if merged < len(env.writes) // 3:
        env.error(f"situation not reached: only {merged} merges between {len(env.writes)} bursts")
    env.check_memory()
    await env.finish()


# DOMAIN MODES
def quarter_stream(env, base, lines, ids):
    """Each ID in turn writes its quarter of every line; returns the handles by line."""
    handles = {}
    for number in range(lines):
        line = base + 64 * number
        for quarter, awid in enumerate(ids):
            handles.setdefault(line, []).append(chunk_write(env, awid, line + 16 * (quarter % 4), 16))
    return handles


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merges_by_domain_mode(dut):
    """Four IDs write the quarters of each line in turn, in each domain mode.

    Per-port strict has one domain, so the quarters merge across IDs. Per-ID domains do not merge
    with each other, although each ID merges with itself. Relaxed lines never merge, so every piece
    leaves as its own write-line with ordered clear.
    """
    env = X1Env(dut, seed=604, round_trip=60, backpressure=0.1, gaps=0.1)
    await env.start()
    flits = FlitLog(env.fabric)
    ids = (4, 5, 6, 7)

    # Per-port strict
    await env.set_dmode(bm.DMODE_PER_PORT)
    strict = quarter_stream(env, 0xC4_0000, 32, ids)
    await env.wait_all(timeout_cycles=40000)
    groups = write_line_groups(env)
    write_lines, merged = merge_counts(groups, set(strict))
    dut._log.info("per-port strict: 128 writes, %d write-lines, %d merges between bursts", write_lines, merged)
    if merged < 32:
        env.error(f"per-port strict: only {merged} merges between the IDs of one domain")

    # Per-ID, each ID also writing its quarter twice
    await env.set_dmode(bm.DMODE_PER_ID)
    per_id = quarter_stream(env, 0xC5_0000, 32, ids + ids)
    await env.wait_all(timeout_cycles=40000)
    groups = write_line_groups(env)
    mixed = [group for group in groups.values() if group[0].line in per_id
             and len({piece.burst.awid for piece in group}) > 1]
    write_lines, merged = merge_counts(groups, set(per_id))
    dut._log.info("per-ID: 256 writes, %d write-lines, %d merges within an ID, %d write-lines with two IDs",
                  write_lines, merged, len(mixed))
    for group in mixed[:4]:
        env.error(f"per-ID: write-line to {group[0].line:#x} holds the bytes of IDs "
                  f"{sorted({piece.burst.awid for piece in group})}")
    if merged < 32:
        env.error(f"per-ID: only {merged} merges within an ID")

    # Relaxed: each write's bytes are applied whole, in any order, and nothing merges
    await env.set_dmode(bm.DMODE_RELAXED)
    first_flit = len(flits.flits)
    relaxed = quarter_stream(env, 0xC6_0000, 32, ids)
    await env.wait_all(timeout_cycles=40000)
    groups = write_line_groups(env)
    write_lines, merged = merge_counts(groups, set(relaxed))
    on_pins = [msg for cycle, channel, msg in flits.flits[first_flit:]
               if channel == "req" and msg.op == OP_WR_LINE and msg.line in relaxed]
    ordered = sum(1 for msg in on_pins if msg.ordered)
    dut._log.info("relaxed: 128 writes, %d write-lines on the pins (%d ordered), %d merges", len(on_pins),
                  ordered, merged)
    if merged or len(on_pins) != 128:
        env.error(f"relaxed: {len(on_pins)} write-lines for 128 writes, {merged} merges")
    if ordered:
        env.error(f"relaxed: {ordered} write-lines with ordered set")
    for line, handles in relaxed.items():
        home = env.home.read_line(line)
        for handle in handles:
            piece = handle.expect.lines[0]
            bad = [offset for offset in range(64) if (piece.mask >> offset) & 1 and home[offset] != piece.data[offset]]
            if bad:
                env.error(f"relaxed: home line {line:#x} differs from its write at bytes {bad[:8]}")
    env.check_memory()
    await env.finish()


# SNOOPS ON LINES BEING MERGED INTO
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_gives_up_a_tail_being_merged_into(dut):
    """An owned tail behind a held head takes merges, is snooped, answers RETURNED and fetches the line again.

    Merges go on before and after the give-up. Every DMA byte and the CPU's store must end at the home.
    """
    env = X1Env(dut, seed=605, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(3)
    awid = 5
    head = 0xD0_0000
    tail = 0xD0_1000
    env.home.delay_next(OP_GRANT, head, 300)
    env.write(awid=awid, addr=head, length=2)
    env.write(awid=awid, addr=tail, length=1, size=4)
    await watched(env, lambda: flits.messages("rsp", OP_GRANT, tail), 1000, "the tail's grant")
    for offset in (16, 32):
        env.write(awid=awid, addr=tail + offset, length=1, size=4)
    await ClockCycles(dut.clk, 20)
    cpu.write(tail + 56, b"\x5a" * 8)
    await watched(env, lambda: answers(flits, tail), 500, "the snoop-response")
    env.write(awid=awid, addr=tail + 48, length=1, size=3)
    env.write(awid=awid, addr=tail + 4, length=1, size=2)
    await env.wait_all()
    await cpus_idle(env, [cpu])
    await drain_cpus(env, [cpu], [tail])

    answered = answers(flits, tail)
    grants = flits.messages("rsp", OP_GRANT, tail)
    requests = [cycle for cycle, _ in flits.messages("req", OP_GET_OWN, tail)]
    releases = [cycle for cycle, _ in flits.messages("req", OP_RELEASE, tail)]
    write_lines = flits.messages("req", OP_WR_LINE, tail)
    head_grant = [cycle for cycle, _ in flits.messages("rsp", OP_GRANT, head)]
    dut._log.info("tail answers %s, get-ownership at %s, %d grants, releases at %s, write-lines %s, head "
                  "granted at %s", answered, requests, len(grants), releases,
                  [f"{msg.mask:#x}@{cycle}" for cycle, msg in write_lines], head_grant)
    if not head_grant or not answered or answered[0][0] > head_grant[0]:
        env.error("situation not reached: the snoop did not land while the head waited")
    elif answered[0][1]:
        env.error("owned tail behind a waiting head, being merged into, answered PENDING; RETURNED expected")
    elif not [cycle for cycle in requests if cycle > answered[0][0]]:
        env.error("the tail answered RETURNED but did not request its line again")
    if len(grants) > RETRY_MAX + 1:
        env.error(f"{len(grants)} grants for the tail, more than RETRY_MAX + 1")
    # Every later write found the tail uncommitted, so all five share one write-line
    count, merged = merge_counts(write_line_groups(env), {tail})
    if count != 1 or merged != 4:
        env.error(f"{count} write-lines to the tail carrying {merged} merges; one write-line with 4 merges expected")
    if env.home.read_line(tail)[56:64] != b"\x5a" * 8:
        env.error("the CPU's store to the tail line was lost")
    env.check_memory()
    await env.finish()


def late_merges(env, line, cut):
    """Write-lines to line that hold a write whose W came before cut together with one whose W came after."""
    handles = handles_by_aw(env)
    found = []
    for group in write_line_groups(env).values():
        if group[0].line != line:
            continue
        bursts = [handles[cycle] for cycle in sorted({piece.burst.cycle for piece in group})]
        if any(handle.w_done_cycle < cut for handle in bursts):
            found += [handle for handle in bursts if handle.w_done_cycle > cut]
    return found


async def spend_dat_out_credits(env):
    """Leave the bridge without DAT out credits and its DAT out queue full, so no line can commit."""
    link = env.fabric.link
    await watched(env, lambda: link.held["dato"] == env.home.grants["dato"], 500, "the DAT out credits")
    link.withhold.add("dato")
    for number in range(env.home.grants["dato"] // 2 + 8):
        env.write(awid=9, addr=0xD2_8000 + 64 * number, length=2)
    await watched(env, lambda: link.held["dato"] == 0, 3000, "every DAT out credit spent")
    await ClockCycles(env.dut.clk, 200)


PENDING_CASES = ["get-ownership outstanding", "owned head"]


@cocotb.parametrize(case=PENDING_CASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def no_merge_after_pending(dut, case):
    """A head that is being merged into is snooped and answers PENDING; it takes no merge after that.

    The head either waits for a held grant, or owns its line while every DAT out credit is spent.
    Writes whose W beats come after the answer must leave in a later write-line. Every DMA byte and
    the CPU's store must end at the home.
    """
    env = X1Env(dut, seed=606 + PENDING_CASES.index(case), backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(4)
    awid = 6
    line = 0xD1_0000
    if case == "owned head":
        await spend_dat_out_credits(env)
    else:
        env.home.delay_next(OP_GRANT, line, 150)
    env.write(awid=awid, addr=line, length=1, size=4)
    env.write(awid=awid, addr=line + 16, length=1, size=4)
    if case == "owned head":
        await watched(env, lambda: flits.messages("rsp", OP_GRANT, line), 500, "the head's grant")
        await ClockCycles(dut.clk, 10)
    else:
        await watched(env, lambda: env.home.owner(line) == 0, 500, "the home granting the head")
    cpu.write(line + 56, b"\xa6" * 8)
    await watched(env, lambda: answers(flits, line), 500, "the snoop-response")
    answered = answers(flits, line)
    later = [env.write(awid=awid, addr=line + 32, length=1, size=4),
             env.write(awid=awid, addr=line + 48, length=1, size=3)]
    if case == "owned head":
        await ClockCycles(dut.clk, 40)
        env.fabric.link.withhold.clear()
    await env.wait_all()
    await cpus_idle(env, [cpu])
    await drain_cpus(env, [cpu], [line])

    grants = [cycle for cycle, _ in flits.messages("rsp", OP_GRANT, line)]
    write_lines = flits.messages("req", OP_WR_LINE, line)
    dut._log.info("%s: answers %s, grants at %s, write-lines %s", case, answered, grants,
                  [f"{msg.mask:#x}@{cycle}" for cycle, msg in write_lines])
    reached = answered and grants and (answered[0][0] > grants[0]) == (case == "owned head")
    if not reached or not write_lines or write_lines[0][0] < answered[0][0]:
        env.error("situation not reached: the snoop did not find the head uncommitted in the wanted state")
    elif not answered[0][1]:
        env.error(f"{case}: the head answered RETURNED; PENDING expected")
    else:
        late = late_merges(env, line, answered[0][0])
        if late:
            env.error(f"{case}: writes whose W came after the PENDING answer at cycle {answered[0][0]} merged "
                      f"into the tracker that gave it: {[handle.expect.describe() for handle in late]}")
    if any(handle.bresp != bm.OKAY for handle in later):
        env.error("a write behind the PENDING answer did not end OKAY")
    if env.home.read_line(line)[56:64] != b"\xa6" * 8:
        env.error("the CPU's store to the line was lost")
    env.check_memory()
    await env.finish()


@cocotb.parametrize(case=PENDING_CASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_head_commits_under_a_merge_stream(dut, case):
    """A head that answered PENDING commits at once while one ID keeps writing its line back to back.

    A snooped grant to the head, or the return of DAT out credits to an owned head, must be followed
    by the head's write-line within 16 cycles, however many writes to the line follow, so the CPU
    waiting at the home is served.
    """
    env = X1Env(dut, seed=618 + PENDING_CASES.index(case), backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(6)
    awid = 6
    line = 0xD1_4000
    if case == "owned head":
        await spend_dat_out_credits(env)
    else:
        env.home.delay_next(OP_GRANT, line, 150)
    env.write(awid=awid, addr=line, length=1, size=4)
    if case == "owned head":
        await watched(env, lambda: flits.messages("rsp", OP_GRANT, line), 500, "the head's grant")
    else:
        await watched(env, lambda: env.home.owner(line) == 0, 500, "the home granting the head")
    cpu.write(line + 56, b"\x6c" * 8)
    await watched(env, lambda: answers(flits, line), 500, "the snoop-response")

    # Back-to-back writes to the line for the rest of the test
    for number in range(160):
        env.write(awid=awid, addr=line + 16 * (number % 3), length=1, size=4)
    start = None
    if case == "owned head":
        await ClockCycles(dut.clk, 40)
        env.fabric.link.withhold.clear()
        start = env.fabric.now()
    else:
        await watched(env, lambda: flits.messages("rsp", OP_GRANT, line), 500, "the held grant")
        start = flits.messages("rsp", OP_GRANT, line)[0][0]
    await watched(env, lambda: flits.messages("req", OP_WR_LINE, line), 2000, "the head's write-line")
    await env.wait_all(timeout_cycles=40000)
    await cpus_idle(env, [cpu])
    await drain_cpus(env, [cpu], [line])

    answered = answers(flits, line)
    write_lines = [cycle for cycle, _ in flits.messages("req", OP_WR_LINE, line)]
    first = write_lines[0] if write_lines else None
    dut._log.info("%s: answer %s, grant or credits back at %s, first write-line at %s, %d write-lines for %d "
                  "writes", case, answered[:1], start, first, len(write_lines), len(env.writes))
    if not answered or not answered[0][1]:
        env.error(f"{case}: the head answered {answered[:1]}, PENDING expected")
    if first is None or first - start > 16:
        env.error(f"{case}: the PENDING head's write-line left at {first}, more than 16 cycles after {start}")
    if env.home.read_line(line)[56:64] != b"\x6c" * 8:
        env.error("the CPU's store to the line was lost")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def no_merge_into_a_final_attempt(dut):
    """With RETRY_MAX 1 a tail is given up once and then makes its final get-ownership as the head.

    Writes whose W beats come after that final get-ownership must leave in a later write-line.
    """
    env = X1Env(dut, seed=612, backpressure=0, gaps=0)
    await env.start()
    await env.reg_write(bm.REG_RETRY_MAX, 1)
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(5)
    awid = 7
    head = 0xD3_0000
    tail = 0xD3_1000
    env.home.delay_next(OP_GRANT, head, 250)
    env.write(awid=awid, addr=head, length=2)
    env.write(awid=awid, addr=tail, length=1, size=4)
    await watched(env, lambda: flits.messages("rsp", OP_GRANT, tail), 1000, "the tail's grant")
    env.write(awid=awid, addr=tail + 16, length=1, size=4)
    await ClockCycles(dut.clk, 10)
    cpu.write(tail + 56, b"\x7e" * 8)
    await watched(env, lambda: len(flits.messages("req", OP_GET_OWN, tail)) >= 2, 1500,
                  "the tail's final get-ownership")
    final = flits.messages("req", OP_GET_OWN, tail)[-1][0]
    later = [env.write(awid=awid, addr=tail + 32, length=1, size=4),
             env.write(awid=awid, addr=tail + 48, length=1, size=3)]
    await env.wait_all()
    await cpus_idle(env, [cpu])
    await drain_cpus(env, [cpu], [tail])

    answered = answers(flits, tail)
    head_grant = [cycle for cycle, _ in flits.messages("rsp", OP_GRANT, head)]
    write_lines = flits.messages("req", OP_WR_LINE, tail)
    dut._log.info("tail answers %s, final get-ownership at %d, head granted at %s, write-lines %s", answered,
                  final, head_grant, [f"{msg.mask:#x}@{cycle}" for cycle, msg in write_lines])
    if not answered or answered[0][1] or not head_grant or final < head_grant[0]:
        env.error("situation not reached: one give-up of the tail, then its final get-ownership as the head")
    late = late_merges(env, tail, final)
    if late:
        env.error(f"writes whose W came after the final get-ownership at cycle {final} merged into that "
                  f"tracker: {[handle.expect.describe() for handle in late]}")
    if any(handle.bresp != bm.OKAY for handle in later):
        env.error("a write behind the final attempt did not end OKAY")
    if env.home.read_line(tail)[56:64] != b"\x7e" * 8:
        env.error("the CPU's store to the tail line was lost")
    env.check_memory()
    await env.finish()


@cocotb.parametrize(mode=["per-ID", "per-port strict"])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpus_store_into_lines_being_merged(dut, mode):
    """Four IDs write bytes 0 to 55 of their lines in small pieces while three CPUs store into bytes 56 to 58.

    Counts the snoop answers of both kinds and the merges, and checks every DMA byte, each CPU's last
    store, the invariants and every B.
    """
    env = X1Env(dut, seed=607, round_trip=60, backpressure=0.2, gaps=0.2, home_options=dict(jitter=40))
    await env.start()
    if mode == "per-port strict":
        await env.set_dmode(bm.DMODE_PER_PORT)
    flits = FlitLog(env.fabric)
    cpus = [env.add_cpu(agent) for agent in (1, 2, 3)]
    rng = random.Random(607)
    lines = {awid: [0xD4_0000 + 0x1000 * awid + 64 * number for number in range(6)] for awid in range(4)}
    every_line = [line for group in lines.values() for line in group]
    stores = {}
    done = []

    async def cpu_program():
        while not done:
            await ClockCycles(dut.clk, rng.randint(10, 50))
            number = rng.randrange(len(cpus))
            line = rng.choice(every_line)
            value = rng.randrange(1, 256)
            cpus[number].write(line + 56 + number, bytes([value]))
            stores[(number, line)] = value

    program = cocotb.start_soon(cpu_program())
    for round_number in range(6):
        for awid in rng.sample(range(4), 4):
            for line in lines[awid]:
                for _ in range(rng.randint(2, 3)):
                    offset = rng.choice((0, 8, 16, 24, 32, 40, 48))
                    chunk_write(env, awid, line + offset, min(rng.choice((8, 16)), 56 - offset))
        await ClockCycles(dut.clk, rng.randint(0, 60))
    await env.wait_all(timeout_cycles=60000)
    done.append(True)
    await program
    await cpus_idle(env, cpus)
    await drain_cpus(env, cpus, every_line)

    watched_lines = set(every_line)
    answered = [msg.pending for _, msg in flits.messages("srsp", OP_SNP_RSP) if msg.line in watched_lines]
    _, merged = merge_counts(write_line_groups(env), watched_lines)
    dut._log.info("%s: %d writes, %d CPU stores, snoops answered %d PENDING and %d RETURNED, %d merges",
                  mode, len(env.writes), len(stores), sum(answered), len(answered) - sum(answered), merged)
    if not answered.count(False) or not answered.count(True) or merged < 50:
        env.error("situation not reached: RETURNED and PENDING answers and 50 merges wanted")
    for (number, line), value in stores.items():
        seen = env.home.read_line(line)[56 + number]
        if seen != value:
            env.error(f"CPU {number + 1}'s last store {value:#04x} to {line:#x} reads {seen:#04x} at the home")
    env.check_memory()
    await env.finish()


# A PARITY FAULT BEHIND A MERGED LINE, THEN A FLAG
PARITY_CASES = ["later beat", "later beat, grant held", "the merged beat", "later beat, then line 0 again"]


@cocotb.parametrize(case=PARITY_CASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_parity_behind_a_merged_line_then_flag(dut, case):
    """The newer burst's first line merges into the older burst's tracker; a W parity error follows.

    The newer burst writes the upper half of line 0, all of line 1 and half of line 2. The parity
    error hits beat 2 (line 1), or beat 0 (the merged half). Lines older than the faulty one are
    written, the rest of the burst and the flag behind it on the same ID never are, and the older
    burst ends OKAY. In the last case a third write of the ID goes to line 0 again while its tracker
    still waits for the held grant. It is younger than the dropped line, so its bytes must never
    reach the home, although the tracker of line 0 is still open.
    """
    env = X1Env(dut, seed=608 + PARITY_CASES.index(case), backpressure=0, gaps=0)
    await env.start()
    awid = 3
    base = 0xD8_0000
    lines = [base + 64 * number for number in range(3)]
    flag_line = 0xD8_8000
    if case in ("later beat, grant held", "later beat, then line 0 again"):
        env.home.delay_next(OP_GRANT, lines[0], 200)
    bad_beat = 0 if case == "the merged beat" else 2
    older = env.write(awid=awid, addr=base, length=1)
    newer = env.write(awid=awid, addr=base + 32, length=4, w_par_beat=bad_beat)
    again = chunk_write(env, awid, base + 8, 8) if case == "later beat, then line 0 again" else None
    flag = env.write(awid=awid, addr=flag_line, length=1, size=0, data=b"\x01")
    await env.wait_all()
    if again is not None:
        dut._log.info("%s: BRESP of the write behind the dropped line %s", case, again.bresp)
        if env.home.read_line(lines[0])[8:16] != older.expect.lines[0].data[8:16]:
            env.error(f"{case}: the write behind the dropped line reached line 0 at the home")

    records = [record for record in env.home.log if record.agent == 0 and record.line == lines[0]]
    masks = [f"{record.mask:#x} {record.status}" for record in records]
    dut._log.info("%s: BRESP older %s, newer %s, flag %s; write-lines to line 0: %s", case, older.bresp,
                  newer.bresp, flag.bresp, masks)
    wanted = (1 << 32) - 1 if bad_beat == 0 else (1 << 64) - 1
    if bad_beat and len(records) != 1:
        env.error(f"situation not reached: {len(records)} write-lines to line 0, one merged write-line wanted")
    if not any(record.mask == wanted and record.status == "applied" for record in records):
        env.error(f"no applied write-line to line 0 with mask {wanted:#x}: {masks}")
    if any(record.mask & ~wanted for record in records):
        env.error(f"bytes of the dropped beat reached line 0: {masks}")
    never_applied(env, set(lines[1:]) | {flag_line}, case)
    env.check_memory()
    await env.finish()


DROP_CASES = ["window miss", "AW address parity"]


@cocotb.parametrize(case=DROP_CASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dropped_burst_between_merges_then_flag(dut, case):
    """A burst that is not performed falls between two writes of one ID to a line whose tracker is still open.

    The dropped burst takes no tracker, so the tail tracker of the domain is still the older write's
    line when the younger write to that line arrives. The younger write and the flag behind it are
    younger than the dropped entry, so they must never reach the home, while the older write is
    written and ends OKAY.
    """
    env = X1Env(dut, seed=614 + DROP_CASES.index(case), backpressure=0, gaps=0)
    await env.start()
    awid = 11
    line = 0xDA_0000
    flag_line = 0xDA_8000
    if case == "window miss":
        await env.set_window(0, bm.Window(en=True, size_log2=32, base=0, target=0))
    env.home.delay_next(OP_GRANT, line, 200)
    older = chunk_write(env, awid, line, 16)
    if case == "window miss":
        dropped = env.write(awid=awid, addr=0x40_0000_0000 + 16, length=1, size=4)
    else:
        dropped = env.write(awid=awid, addr=line + 16, length=1, size=4, aw_addr_par=(1,))
    younger = chunk_write(env, awid, line + 32, 16)
    flag = env.write(awid=awid, addr=flag_line, length=1, size=0, data=b"\x01")
    await env.wait_all()

    records = [record for record in env.home.log if record.agent == 0 and record.line == line]
    dut._log.info("%s: BRESP older %s, dropped %s, younger %s, flag %s; write-lines to the line: %s", case,
                  older.bresp, dropped.bresp, younger.bresp, flag.bresp,
                  [f"{record.mask:#x} {record.status}" for record in records])
    if len(records) != 1 or records[0].mask != older.expect.lines[0].mask:
        env.error(f"{case}: write-lines to {line:#x} are {[hex(record.mask) for record in records]}, "
                  f"the older write's mask {older.expect.lines[0].mask:#x} alone expected")
    never_applied(env, {flag_line}, case)
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def zero_strobe_pieces_in_a_merge_stream(dut):
    """A merge stream on one ID in which some beats and whole line pieces carry no strobe.

    Empty pieces are resolved without fabric traffic and must neither break the merge nor write
    their line.
    """
    env = X1Env(dut, seed=616, round_trip=60, backpressure=0.1, gaps=0.1)
    await env.start()
    rng = random.Random(616)
    base = 0xDC_0000
    for number in range(300):
        addr = base + 32 * (number % 120)
        if rng.random() < 0.3:
            env.write(awid=12, addr=addr, length=3, strobes=[rng.choice((0, FULL)), 0, rng.choice((0, FULL))])
        else:
            env.write(awid=12, addr=addr, length=1, strobes=[rng.choice((0, FULL, FULL, 0xFFFF0000))])
    await env.wait_all(timeout_cycles=40000)

    write_lines, merged = merge_counts(write_line_groups(env))
    empty = sum(handle.expect.null_pieces for handle in env.writes)
    on_pins = sum(1 for record in env.home.log if record.agent == 0)
    dut._log.info("%d writes with %d empty pieces, %d write-lines, %d merges between bursts", len(env.writes),
                  empty, on_pins, merged)
    if empty < 50 or merged < 50:
        env.error(f"situation not reached: {empty} empty pieces and {merged} merges, 50 of each wanted")
    for record in env.home.log:
        if record.agent == 0 and record.mask == 0:
            env.error(f"write-line to {record.line:#x} with an empty mask")
    env.check_memory()
    await env.finish()


# FLUSH AND WINDOW CHANGE IN A MERGE STREAM
def merge_stream(env, base, count, ids=(0, 1)):
    """32-byte writes on the first ID and 16-byte writes on the second, walking their own pages."""
    handles = []
    for number in range(count):
        handles.append(chunk_write(env, ids[0], base + 32 * (number % 128), 32))
        if number % 2 == 0:
            handles.append(chunk_write(env, ids[1], base + 0x1000 + 16 * ((number // 2) % 256), 16))
    return handles


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_in_a_merge_stream(dut):
    """CMD.flush lands in a stream of merging writes; the bridge then resumes and merges again.

    A burst answered OKAY must have every line applied, nothing may stay owned, the flush must end
    within 4,000 cycles, and the stream after the resume must merge and land whole.
    """
    env = X1Env(dut, seed=609, round_trip=60, backpressure=0.2, gaps=0.1)
    await env.start()
    before = merge_stream(env, 0xE0_0000, 240)
    await watched(env, lambda: env.w_seen >= 120, 5000, "a third of the stream's W beats")
    took = await env.flush()
    dut._log.info("flush in the merge stream reached the safe state in %d cycles (limit %d)", took, FLUSH_LIMIT)
    if took > FLUSH_LIMIT:
        env.error(f"flush took {took} cycles, the limit is {FLUSH_LIMIT}")
    await env.wait_all()
    groups = write_line_groups(env)
    _, merged_before = merge_counts(groups)
    okay = sum(1 for handle in before if handle.bresp == bm.OKAY)
    dut._log.info("before the flush: %d of %d writes OKAY, %d merges", okay, len(before), merged_before)
    if merged_before < 20 or okay == len(before):
        env.error(f"situation not reached: {merged_before} merges, {okay} of {len(before)} writes OKAY")
    env.check_memory()
    await env.check_failed_domains()
    await env.resume()

    after = merge_stream(env, 0xE2_0000, 120)
    await env.wait_all(timeout_cycles=40000)
    _, merged_after = merge_counts(write_line_groups(env), {line.line for h in after for line in h.expect.lines})
    dut._log.info("after the resume: %d writes, %d merges", len(after), merged_after)
    if merged_after < 20:
        env.error(f"only {merged_after} merges after the resume")
    if any(handle.bresp != bm.OKAY for handle in after):
        env.error("a write after the resume did not end OKAY")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_change_in_a_merge_stream(dut):
    """A window change is applied while a merge stream runs through a window that keeps its mapping.

    The port closes and drains in the middle of the stream, the apply must end within 2,000 cycles,
    and a stream through the newly mapped page must land at its target.
    """
    env = X1Env(dut, seed=610, round_trip=60, backpressure=0.2, gaps=0.1)
    await env.start()
    merge_stream(env, 0x90_0000, 240)
    await watched(env, lambda: env.w_seen >= 120, 5000, "a third of the stream's W beats")

    # Window 0 keeps 0x90_0000 to 0x9F_FFFF, window 1 maps one page, window 2 the rest
    await env.set_window(0, bm.Window(en=True, size_log2=20, base=0x900, target=0x900), apply=False)
    await env.set_window(1, bm.Window(en=True, size_log2=12, base=0xA00, target=0xC00), apply=False)
    await env.set_window(2, bm.Window(en=True, size_log2=40, base=0, target=0), apply=False)
    start = env.fabric.now()
    in_flight = len([handle for handle in env.writes if handle.aw_cycle is not None and handle.bresp is None])
    status = await env.apply(timeout_cycles=APPLY_LIMIT)
    took = env.fabric.now() - start
    dut._log.info("window change with %d writes in flight done in %d cycles (limit %d)", in_flight, took,
                  APPLY_LIMIT)
    if status != bm.APPLY_DONE or took > APPLY_LIMIT:
        env.error(f"window change ended with status {status} after {took} cycles")
    if in_flight < 8:
        env.error(f"situation not reached: {in_flight} writes in flight at the apply")
    await env.wait_all(timeout_cycles=40000)

    moved = [chunk_write(env, 0, 0xA0_0000 + 32 * number, 32) for number in range(64)]
    await env.wait_all(timeout_cycles=40000)
    targets = {line.line for handle in moved for line in handle.expect.lines}
    groups = write_line_groups(env)
    write_lines, merged = merge_counts(groups)
    _, merged_moved = merge_counts(groups, targets)
    dut._log.info("%d write-lines, %d merges, %d of them in the moved page", write_lines, merged, merged_moved)
    if not targets or min(targets) < 0xC0_0000 or max(targets) >= 0xC0_1000:
        env.error(f"the moved page was expected at 0xc00000, the model gives {sorted(targets)[:2]}")
    if merged_moved < 16:
        env.error(f"only {merged_moved} merges in the moved page")
    never_applied(env, {0xA0_0000 + 64 * number for number in range(32)}, "untranslated page")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merge_through_aliased_windows(dut):
    """Windows 0 and 1 map two pages onto one, so different AXI lines meet on one fabric line.

    One ID alternating between the two aliases must merge, because the tracker holds the fabric
    line. Two IDs on the two aliases must never have two trackers on one line at once, which the
    home model reports as a second get-ownership of the line.
    """
    env = X1Env(dut, seed=613, round_trip=60, backpressure=0.1, gaps=0.1)
    await env.start()
    await env.set_window(0, bm.Window(en=True, size_log2=12, base=0xF00, target=0xF20), apply=False)
    await env.set_window(1, bm.Window(en=True, size_log2=12, base=0xF10, target=0xF20), apply=False)
    await env.set_window(2, bm.Window(en=True, size_log2=40, base=0, target=0), apply=False)
    await env.apply()
    aliases = (0xF0_0000, 0xF1_0000)

    # One ID, quarters alternating between the aliases
    for number in range(24):
        for quarter in range(4):
            chunk_write(env, 1, aliases[quarter % 2] + 64 * number + 16 * quarter, 16)
    await env.wait_all(timeout_cycles=40000)
    one_id = {0xF2_0000 + 64 * number for number in range(24)}
    write_lines, merged = merge_counts(write_line_groups(env), one_id)
    dut._log.info("one ID over two aliases: 96 writes, %d write-lines, %d merges", write_lines, merged)
    if merged < 48:
        env.error(f"one ID over two aliases of a line: only {merged} merges in {write_lines} write-lines")

    # Two IDs, one on each alias of the same lines
    for number in range(24):
        for quarter in range(4):
            awid = 2 + quarter % 2
            chunk_write(env, awid, aliases[quarter % 2] + 0x800 + 64 * number + 16 * quarter, 16)
    await env.wait_all(timeout_cycles=40000)
    two_ids = {0xF2_0800 + 64 * number for number in range(24)}
    groups = write_line_groups(env)
    mixed = [group for group in groups.values() if group[0].line in two_ids
             and len({piece.burst.awid for piece in group}) > 1]
    write_lines, merged = merge_counts(groups, two_ids)
    dut._log.info("two IDs over two aliases: 96 writes, %d write-lines, %d merges, %d write-lines with two IDs",
                  write_lines, merged, len(mixed))
    if mixed:
        env.error(f"{len(mixed)} write-lines hold the bytes of two per-ID domains")
    for line in sorted(two_ids):
        home = env.home.read_line(line)
        for handle in env.writes:
            for piece in handle.expect.lines:
                if piece.line != line:
                    continue
                bad = [offset for offset in range(64)
                       if (piece.mask >> offset) & 1 and home[offset] != piece.data[offset]]
                if bad:
                    env.error(f"line {line:#x} differs at bytes {bad[:8]} from the write of ID {handle.expect.awid}")
    env.check_memory()
    await env.finish()


# B RESPONSES OF MERGED BURSTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def b_of_bursts_merged_into_one_write_line(dut):
    """Four 16-byte writes merge into one line, which the home acknowledges OKAY or with error, whose
    grant carries an error, or whose write buffer row is read with a parity error.

    OKAY: every B follows the write-ack of that write-line, in AW order. Write-ack error: every merged
    burst ends SLVERR, the domain is not marked failed, and the home refuses the next write-line.
    Grant error and write buffer parity: every merged burst ends SLVERR, the domain is marked failed
    and a flag behind ends SLVERR without being written.
    """
    env = X1Env(dut, seed=611, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)

    def quarters(awid, line):
        return [chunk_write(env, awid, line + 16 * quarter, 16) for quarter in range(4)]

    def single_write_line(line, what):
        records = [record for record in env.home.log if record.agent == 0 and record.line == line]
        if len(records) != 1 or records[0].mask != (1 << 64) - 1:
            env.error(f"situation not reached, {what}: write-lines to {line:#x} are "
                      f"{[f'{record.mask:#x}' for record in records]}, one merged write-line wanted")
        return records[0] if records else None

    # Acknowledged OKAY
    line = 0xE8_0000
    env.home.delay_next(OP_GRANT, line, 60)
    okay = quarters(8, line)
    await env.wait_all()
    record = single_write_line(line, "OKAY")
    if record is not None:
        acks = [cycle for cycle, msg in flits.messages("rsp", OP_WR_ACK)
                if msg.domain == record.domain and msg.seq == record.seq]
        for handle in okay:
            if handle.bresp != bm.OKAY or not acks or handle.b_cycle <= acks[0]:
                env.error(f"{handle.expect.describe()}: BRESP {handle.bresp} at cycle {handle.b_cycle}, "
                          f"write-ack at {acks[:1]}")
    cycles = [handle.b_cycle for handle in okay]
    if cycles != sorted(cycles):
        env.error(f"B responses of the merged bursts out of AW order: {cycles}")

    # Write-ack with error status
    line = 0xE8_1000
    env.home.delay_next(OP_GRANT, line, 60)
    env.home.fail_next(OP_WR_ACK, line)
    refused = quarters(9, line)
    behind = env.write(awid=9, addr=line + 64, length=2)
    for handle in refused + [behind]:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    env.expect_fault(bm.FC_WACK_ERR)
    await env.wait_all()
    single_write_line(line, "write-ack error")
    statuses = [record.status for record in env.home.log if record.line == line + 64]
    if statuses != ["refused"]:
        env.error(f"the write-line behind the write-ack error was {statuses} at the home, refused expected")
    if 9 in await read_failed_domains(env):
        env.error("a write-ack with error status marked domain 9 failed")
    env.error_domains.discard(9)

    # Grant with error status
    line = 0xE8_2000
    env.home.delay_next(OP_GRANT, line, 60)
    env.home.fail_next(OP_GRANT, line)
    failed = quarters(10, line)
    for handle in failed:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    env.model.failed.add(10)
    flag = env.write(awid=10, addr=0xE8_8000, length=1, size=0, data=b"\x01")
    env.expect_fault(bm.FC_GRANT_ERR)
    await env.wait_all()
    grants = flits.messages("rsp", OP_GRANT, line)
    if len(grants) != 1:
        env.error(f"situation not reached: {len(grants)} grants for the merged line, one wanted")
    never_applied(env, {line, 0xE8_8000}, "grant error")

    # Write buffer parity: the armed flip hits the merged line's row as it commits
    line = 0xE8_3000
    env.home.delay_next(OP_GRANT, line, 100)
    poisoned = quarters(13, line)
    await ClockCycles(dut.clk, 40)
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (5 << 8) | 11)
    for handle in poisoned:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    env.model.failed.add(13)
    env.expect_fault(bm.FC_WBUF_PAR)
    await watched(env, lambda: flits.messages("req", OP_RELEASE, line), 1000, "the release of the poisoned line")
    buffer_flag = env.write(awid=13, addr=0xE8_8040, length=1, size=0, data=b"\x01")
    await env.wait_all()
    requests = flits.messages("req", OP_GET_OWN, line)
    if len(requests) != 1:
        env.error(f"situation not reached: {len(requests)} get-ownerships for the poisoned line, one wanted")
    never_applied(env, {line, 0xE8_8040}, "write buffer parity")
    dut._log.info("BRESP OKAY case %s, write-ack error %s and %s behind, grant error %s and flag %s, write "
                  "buffer parity %s and flag %s", [h.bresp for h in okay], [h.bresp for h in refused],
                  behind.bresp, [h.bresp for h in failed], flag.bresp, [h.bresp for h in poisoned],
                  buffer_flag.bresp)
    env.check_memory()
    await env.finish()
