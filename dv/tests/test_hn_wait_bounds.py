import cocotb

from dv.env.hn_credits import LinePool, answers, capped_env, give_back, hold, home_holds, line_data
from dv.env.hn_ext import HFC
from dv.env.hn_scenarios import completed
from dv.model.hn_flit import (
    FULL_MASK,
    LINE_BYTES,
    NUM_SETS,
    NUM_WAYS,
    OP_GET_OWN,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    decode,
    op_name,
    set_of,
)

LIMIT_US = 200
CAP_SHARE = 8  # four agents share the 32 request trackers and 32 write entries
ACK_ROOM = 5  # write-acks that an agent's answer queue and port hold beyond its write entries
TICK_DIV = 2
SNP_TIMEOUT = 40  # ticks, so 80 cycles
TIMEOUT_CYCLES = SNP_TIMEOUT * TICK_DIV

# BOUNDS
# A wait is timed from the first tick at which all its conditions hold, and we allow one tick either
# side. The conditions can first hold once the waiting request is on the REQ pins, or the PENDING
# answer on the SRSP pins. They hold at the latest once the request is decided, within the 12 cycles
# of a grant that needs no snoop, or once the answer is applied 4 cycles after the pins. A fault
# reaches fault_event_o 2 cycles later, so 16 cycles cover the latest case.
PIPELINE = 16
SRSP_APPLIED = 4
DROP_LIMIT = 40  # cycles from the fault event to the acknowledge falling
FINISH_LIMIT = 200  # cycles from the link-down to the waiting request's answer
PROMPT_LIMIT = 300  # a read of about 61 cycles behind an eviction that waits for a write-line
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's own requests
STUCK_WAIT = 100  # cycles after which a write-line not yet written to memory counts as waiting
SETTLE = 300  # cycles for the holder's requests to be decided and their memory reads to return
WATCH = 2000  # cycles a missing timeout watches the waiting request for
RETURN_AT = TIMEOUT_CYCLES // 2  # credits given back halfway through the timeout
QUIET = 4 * TIMEOUT_CYCLES  # cycles watched for faults where nothing may time out
OFF_WAIT = 1000  # cycles a wait lasts with SNP_TIMEOUT 0
READ_TIME = 64  # a read lives about 61 cycles from its flit to its last beat
RACE_OFFSETS = (0, 1, 2, 3, 4, 6, 8)  # cycles from the asker's flit to the holder's

BRIDGE, OTHER, HOLDER, ASKER = 0, 1, 2, 3
SET_STRIDE = NUM_SETS * LINE_BYTES
SET_BASE = 0x700_0000
FIRST_SET = 0x200  # clear of the sets that the fresh lines of LinePool take
POOL_BASE = 0x600_0000
SPEND_OP = {"rsp": OP_GET_OWN, "dato": OP_RD_ONCE}


# SET-UP
async def bring_up(dut, seed, timeout=SNP_TIMEOUT):
    return await capped_env(dut, seed, CAP_SHARE, timeout, TICK_DIV)


def set_lines(number, count=NUM_WAYS + 3):
    """Lines of one snoop filter set (address bits 15:6 equal), a different set for each number."""
    lines = [SET_BASE + LINE_BYTES * (FIRST_SET + number) + SET_STRIDE * index for index in range(count)]
    assert len({set_of(line) for line in lines}) == 1
    return lines


def ask(env, agent, op, line, number=0):
    new_data = line_data(number) if op == OP_GET_OWN else None
    assert env.cpu(agent).request(op, line, new_data=new_data), f"agent {agent} could not send {op_name(op)}"


def record(env, agent, op, line, mark):
    found = [r for r in answers(env.core, agent, start=mark) if r["op"] == op and r["line"] == line]
    return found[0] if found else None


async def on_pins(env, agent, op, line, mark):
    """Cycle at which the agent's request is on the REQ pins."""
    await env.wait_for(lambda: record(env, agent, op, line, mark) is not None, 100,
                       f"agent {agent}'s {op_name(op)} of {line:#x} on the REQ pins")
    return record(env, agent, op, line, mark)["sent"]


async def request(env, agent, op, line, number=0):
    """Sends one request; returns its REQ cycle, the flit log mark and the agent's completed count before it."""
    mark, count = len(env.core.flit_log), len(env.cpu(agent).completed)
    ask(env, agent, op, line, number)
    return await on_pins(env, agent, op, line, mark), mark, count


async def spend(env, agent, pool, lines):
    """The agent stops returning credits of pool and asks until the home holds none; returns the lines asked."""
    cpu = env.cpu(agent)
    await env.wait_for(lambda: not env.ports[agent].owed[pool], 200, f"agent {agent}'s {pool} credits returned")
    hold(env.core, agent, pool)
    asked = []
    while home_holds(env.core, agent, pool):
        line = lines.take()[0]
        count = len(cpu.completed)
        ask(env, agent, SPEND_OP[pool], line, len(asked))
        await completed(env, cpu, SPEND_OP[pool], line, count, limit=PROMPT_LIMIT)
        asked.append(line)
    return asked


async def fill_write_entries(env, agent, owned):
    """With its RSP credits spent, the agent writes back owned lines one at a time until one is not written
    to memory, so its write entries are full of write-acks. Returns the count written."""
    cpu = env.cpu(agent)
    mark = len(env.core.flit_log)
    for written, line in enumerate(owned):
        issued = env.memory.counts["aw"]
        cpu.write_back(line)
        for _ in range(STUCK_WAIT):
            if env.memory.counts["aw"] > issued:
                break
            await env.step()
        else:
            break
    else:
        raise AssertionError(f"all {len(owned)} write-lines of agent {agent} were written while their write-acks "
                             f"waited for RSP credits")
    late = [c for c, a, ch, _ in env.core.flit_log[mark:] if a == agent and ch == "rsp"]
    assert not late, f"an RSP flit reached agent {agent} with no RSP credit at the home"
    env.log.info("agent %d: %d write-lines written with their write-acks waiting, the next one waits", agent,
                 written)
    assert written >= CAP_SHARE, f"agent {agent}'s write-line waited with {written} write entries, below its cap"
    return written


async def spend_and_fill(env, agent, pool):
    """Owned lines for the write entries, then the RSP credits spent and the write entries filled."""
    extra = pool.take(2 * CAP_SHARE)
    await own(env, agent, extra)
    spent = await spend(env, agent, "rsp", pool)
    return await fill_write_entries(env, agent, spent + extra)


async def own(env, agent, lines):
    cpu = env.cpu(agent)
    for line in lines:
        ask(env, agent, OP_RD_UNIQUE, line)
    await env.wait_for(lambda: all(line in cpu.cache for line in lines), 2000,
                       f"agent {agent} owning {len(lines)} lines")


async def held_answers(env, pool, op, lines):
    """The holder, its pool spent, asks for lines; their answers wait for its credits."""
    mark, since = len(env.core.flit_log), env.cycle
    for number, line in enumerate(lines):
        ask(env, HOLDER, op, line, number)
    await env.cycles(SETTLE)
    channel = "rsp" if pool == "rsp" else "dato"
    late = [c for c, a, ch, _ in env.core.flit_log[mark:] if a == HOLDER and ch == channel]
    assert not late, f"agent {HOLDER} got {channel} flits at {late} with no {pool} credit at the home"
    assert all(line in env.cpu(HOLDER).outstanding for line in lines)
    codes = env.faults.codes(since)
    assert not codes, f"fault codes {codes} while the held answers waited with nobody behind them"


def links_lost(env, lost):
    return [len(downs) - count for downs, count in zip(env.core.downs, lost)]


def srsp_of(env, agent, since):
    """(cycle, message) of each snoop response the agent sent from since."""
    found = []
    for cycle, a, channel, what in env.core.flit_log:
        if a == agent and channel == "srsp" and cycle >= since:
            found.append((cycle, decode(what)[0]))
    return found


# A WAIT THAT MUST END THROUGH THE TIMEOUT
async def ends_by_timeout(env, wait, pool, allowed=(), finish=True):
    """wait holds since, first and last (the earliest and latest cycles at which the wait's conditions can
    first hold), op, line, mark and count of the asker's request, and what. The holder must be taken down
    with HFC_SNP_TIMEOUT and the asker's request answered after that."""
    log = env.log
    code = HFC["SNP_TIMEOUT"]
    since, first, last = wait["since"], wait["first"], wait["last"]
    op, line, mark = wait["op"], wait["line"], wait["mark"]
    lost = wait["lost"]
    earliest = first + (SNP_TIMEOUT - 1) * TICK_DIV
    latest = last + (SNP_TIMEOUT + 1) * TICK_DIV + PIPELINE
    while env.faults.first(code, since) is None and env.cycle <= latest:
        await env.step()
    seen = env.faults.first(code, since)
    if seen is None:
        # Watch on, so that the failure says what became of the waiting request.
        while env.cycle < first + WATCH and record(env, ASKER, op, line, mark)["done"] is None:
            await env.step()
        done = record(env, ASKER, op, line, mark)["done"]
        state = f"answered at {done}" if done else f"unanswered {env.cycle - first} cycles after the wait began"
        late = env.faults.first(code, since)
        late = f", HFC_SNP_TIMEOUT only at {late}" if late is not None else ""
        raise AssertionError(f"{wait['what']}: no HFC_SNP_TIMEOUT by cycle {latest} ({latest - first} cycles after "
                             f"{first}){late}; agent {ASKER}'s {op_name(op)} of {line:#x} is {state}, faults seen "
                             f"{env.faults.codes(since)}, links lost {links_lost(env, lost)}")
    log.info("%s: HFC_SNP_TIMEOUT at %d, wait from %d to %d, window %d to %d", wait["what"], seen, first, last,
             earliest, latest)
    assert seen >= earliest, f"HFC_SNP_TIMEOUT at {seen}, before {SNP_TIMEOUT - 1} ticks from {first}"
    await env.wait_for(lambda: links_lost(env, lost)[HOLDER] > 0, DROP_LIMIT,
                       f"agent {HOLDER}'s link taken down after the timeout")
    down = env.core.downs[HOLDER][lost[HOLDER]][0]
    give_back(env.core, HOLDER, pool)
    found = await env.reg("FAULT_FIRST")
    assert found & 0x8000_FFFF == 0x8000_0000 | HOLDER << 8 | code, \
        f"FAULT_FIRST {found:#x}, expected code {code} with index {HOLDER}"
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after HFC_SNP_TIMEOUT"
    codes = env.faults.codes(since)
    assert set(codes) <= {code, *allowed}, f"fault codes {codes}, expected HFC_SNP_TIMEOUT only"
    if set(codes) - {code}:
        log.info("%s: fault codes %s after the timeout", wait["what"], codes)

    # The waiting request runs on
    got = await completed(env, env.cpu(ASKER), op, line, wait["count"], limit=FINISH_LIMIT)
    done = record(env, ASKER, op, line, mark)["done"]
    log.info("%s: agent %d down at %d, agent %d answered at %d", wait["what"], HOLDER, down, ASKER, done)
    assert done >= down, f"agent {ASKER} answered at {done}, before agent {HOLDER}'s link went down at {down}"
    if op != OP_GET_OWN:
        assert got == env.memory.line(line), f"agent {ASKER} read other bytes than memory holds for {line:#x}"
    others = [count for a, count in enumerate(links_lost(env, lost)) if a != HOLDER]
    assert others == [0, 0, 0], f"other agents lost their links {others} times"

    ups = len(env.core.ups[HOLDER])
    await env.wait_for(lambda: len(env.core.ups[HOLDER]) > ups and env.ports[HOLDER].up, LINK_LIMIT,
                       f"agent {HOLDER} back up")
    await env.clear_faults()
    if finish:
        await env.finish()


# THE SAME WAIT WITH THE CREDITS BACK IN TIME
async def ends_in_time(env, wait, pool, held):
    """The holder gives its credits back halfway through the timeout; nothing times out and everyone is answered."""
    log = env.log
    since, op, line, mark = wait["since"], wait["op"], wait["line"], wait["mark"]
    await env.wait_for(lambda: env.cycle >= wait["first"] + RETURN_AT, RETURN_AT + 1, "half the timeout")
    assert record(env, ASKER, op, line, mark)["done"] is None, \
        f"{wait['what']}: agent {ASKER} answered while agent {HOLDER} still held its {pool} credits"
    returned = env.cycle
    give_back(env.core, HOLDER, pool)
    await completed(env, env.cpu(ASKER), op, line, wait["count"], limit=PROMPT_LIMIT)
    done = record(env, ASKER, op, line, mark)["done"]
    holder = env.cpu(HOLDER)
    await env.wait_for(lambda: not any(held_line in holder.outstanding for held_line in held), PROMPT_LIMIT,
                       f"agent {HOLDER}'s held answers")
    await env.wait_for(lambda: env.cycle >= returned + QUIET, QUIET + 1, "the watch for faults")
    codes = env.faults.codes(since)
    assert not codes, f"{wait['what']}: fault codes {codes} although the credits came back in time"
    lost = links_lost(env, wait["lost"])
    assert lost == [0, 0, 0, 0], f"{wait['what']}: links lost {lost} although the credits came back in time"
    log.info("%s: credits back at %d, agent %d answered at %d, no fault", wait["what"], returned, ASKER, done)
    await env.finish()


def begin(env, what, op, line):
    return {"what": what, "op": op, "line": line, "since": env.cycle, "lost": [len(d) for d in env.core.downs]}


# WAY WAIT: THE HOLDER'S DECIDED REQUESTS HOLD EVERY WAY OF THE SET
async def way_wait(dut, seed, pool, ask_op, number, mode):
    """The holder's requests of eight lines of one set are decided and their answers wait for its credits,
    so every way of the set is held. The asker's request of a ninth line of the set waits for a way."""
    env = await bring_up(dut, seed, timeout=0 if mode == "off" else SNP_TIMEOUT)
    lines = set_lines(number)
    await spend(env, HOLDER, pool, LinePool(POOL_BASE))
    held = lines[:NUM_WAYS]
    await held_answers(env, pool, OP_RD_SHARED if pool == "dato" else OP_GET_OWN, held)
    await env.clear_faults()
    wait = begin(env, f"way wait behind {pool} held answers", ask_op, lines[NUM_WAYS])
    sent, wait["mark"], wait["count"] = await request(env, ASKER, ask_op, lines[NUM_WAYS], 0x51)
    wait["first"] = wait["last"] = sent
    if mode == "timeout":
        await ends_by_timeout(env, wait, pool)
    elif mode == "in_time":
        await ends_in_time(env, wait, pool, held)
    else:
        await timeout_off(env, wait, pool, held)


async def timeout_off(env, wait, pool, held):
    """With SNP_TIMEOUT 0 the asker waits until the holder gives its credits back."""
    op, line, mark = wait["op"], wait["line"], wait["mark"]
    await env.wait_for(lambda: env.cycle >= wait["first"] + OFF_WAIT, OFF_WAIT + 1, "the wait")
    codes = env.faults.codes(wait["since"])
    assert not codes, f"fault codes {codes} with SNP_TIMEOUT 0"
    lost = links_lost(env, wait["lost"])
    assert lost == [0, 0, 0, 0], f"links lost {lost} with SNP_TIMEOUT 0"
    assert record(env, ASKER, op, line, mark)["done"] is None, \
        f"agent {ASKER} got a way while agent {HOLDER}'s held answers kept every way of the set"
    returned = env.cycle
    give_back(env.core, HOLDER, pool)
    await completed(env, env.cpu(ASKER), op, line, wait["count"], limit=PROMPT_LIMIT)
    env.log.info("SNP_TIMEOUT 0: agent %d answered at %d, credits back at %d", ASKER,
                 record(env, ASKER, op, line, mark)["done"], returned)
    await env.finish()


# LATER REQUEST OF THE LINE BEHIND A HELD ANSWER
async def line_wait(dut, seed, number):
    """The holder's read-shared data waits for DAT out credits and the asker's read-shared of the same line
    waits behind it."""
    env = await bring_up(dut, seed)
    line = set_lines(number)[0]
    await spend(env, HOLDER, "dato", LinePool(POOL_BASE))
    await held_answers(env, "dato", OP_RD_SHARED, [line])
    await env.clear_faults()
    wait = begin(env, "read-shared behind held read data of its line", OP_RD_SHARED, line)
    sent, wait["mark"], wait["count"] = await request(env, ASKER, OP_RD_SHARED, line)
    wait["first"] = wait["last"] = sent
    await ends_by_timeout(env, wait, "dato")


# VICTIM TAKEN WHILE THE HOLDER ASKS FOR IT
async def victim_race(dut, seed):
    """Seven ways of a set are held by the holder's answers waiting for DAT out credits, and the eighth holds
    line V, shared by another agent. The asker's request of a ninth line must take V as its victim, and the
    holder asks for V a few cycles later. Where the holder's request of V is admitted ahead of the eviction,
    the eviction runs after it and waits behind its held data, so the asker waits for a way of that set."""
    env = await bring_up(dut, seed)
    outcomes = []
    for number, offset in enumerate(RACE_OFFSETS):
        lines = set_lines(20 + number)
        victim, target = lines[NUM_WAYS - 1], lines[NUM_WAYS]
        await spend(env, HOLDER, "dato", LinePool(POOL_BASE + number * 0x1_0000))
        _, mark, count = await request(env, OTHER, OP_RD_SHARED, victim)
        await completed(env, env.cpu(OTHER), OP_RD_SHARED, victim, count, limit=PROMPT_LIMIT)
        await held_answers(env, "dato", OP_RD_SHARED, lines[:NUM_WAYS - 1])
        await env.clear_faults()
        wait = begin(env, f"victim race at offset {offset}", OP_RD_SHARED, target)
        sent, wait["mark"], wait["count"] = await request(env, ASKER, OP_RD_SHARED, target)
        await env.wait_for(lambda: env.cycle >= sent + offset, offset + 1, "the offset")
        asked, _, _ = await request(env, HOLDER, OP_RD_SHARED, victim)
        # The held data waits for room once its memory read is back, at most a read's time after its flit.
        wait["first"], wait["last"] = sent, max(sent, asked + READ_TIME)
        latest = wait["last"] + (SNP_TIMEOUT + 1) * TICK_DIV + PIPELINE
        code = HFC["SNP_TIMEOUT"]
        while env.cycle <= latest and env.faults.first(code, wait["since"]) is None and \
                record(env, ASKER, OP_RD_SHARED, target, wait["mark"])["done"] is None:
            await env.step()
        done = record(env, ASKER, OP_RD_SHARED, target, wait["mark"])["done"]
        if done is not None and env.faults.first(code, wait["since"]) is None:
            assert done - sent <= PROMPT_LIMIT, f"offset {offset}: answered {done - sent} cycles after its flit"
            outcomes.append(f"offset {offset}: holder's flit {asked - sent} cycles after, answered "
                            f"{done - sent} cycles after its flit, no fault")
            give_back(env.core, HOLDER, "dato")
            await env.wait_for(lambda: not env.cpu(HOLDER).outstanding, PROMPT_LIMIT, f"agent {HOLDER}'s held data")
            await env.drain()
            env.core.write_back_all()
            await env.drain()
            codes = env.faults.codes(wait["since"])
            assert not codes, f"offset {offset}: fault codes {codes} although nobody waited on agent {HOLDER}"
        else:
            await ends_by_timeout(env, wait, "dato", finish=False)
            outcomes.append(f"offset {offset}: holder's flit {asked - sent} cycles after, ended through the timeout")
        dut._log.info(outcomes[-1])
    await env.finish()


# NO WAIT FOR A WAY
async def ways_partly_held(dut, seed):
    """Seven ways held by answers waiting for DAT out credits. A request that finds a free way, a read-once,
    which is never recorded, and a request whose victim no request holds wait for nothing, and nothing
    times out however long the held answers wait."""
    env = await bring_up(dut, seed)
    lines = set_lines(9)
    await spend(env, HOLDER, "dato", LinePool(POOL_BASE))
    held = lines[:NUM_WAYS - 1]
    await held_answers(env, "dato", OP_RD_SHARED, held)
    await env.clear_faults()
    since = env.cycle
    lost = [len(d) for d in env.core.downs]
    steps = ((ASKER, OP_RD_SHARED, lines[NUM_WAYS - 1], "takes the free way"),
             (ASKER, OP_RD_ONCE, lines[NUM_WAYS], "is never recorded"),
             (OTHER, OP_RD_SHARED, lines[NUM_WAYS + 1], "evicts the line that no request holds"))
    for agent, op, line, why in steps:
        sent, mark, count = await request(env, agent, op, line)
        await completed(env, env.cpu(agent), op, line, count, limit=PROMPT_LIMIT)
        done = record(env, agent, op, line, mark)["done"]
        dut._log.info("agent %d's %s of %#x, which %s, answered %d cycles after its flit", agent, op_name(op), line,
                      why, done - sent)
    await env.cycles(QUIET)
    codes = env.faults.codes(since)
    assert not codes, f"fault codes {codes} although no request waited on agent {HOLDER}'s credits"
    assert links_lost(env, lost) == [0, 0, 0, 0], f"links lost {links_lost(env, lost)}"
    assert all(line in env.cpu(HOLDER).outstanding for line in held), "a held answer left without a credit"
    give_back(env.core, HOLDER, "dato")
    await env.wait_for(lambda: not env.cpu(HOLDER).outstanding, PROMPT_LIMIT, f"agent {HOLDER}'s held answers")
    await env.finish()


# PENDING OWNER HELD BEHIND ITS OWN WRITE-ACKS
async def pending_owner(dut, seed, number, victim, mode):
    """The holder owns eight lines of one set and its write entries are full of write-acks waiting for RSP
    credits. The asker either reads one of those lines (victim False) or a ninth line of the set, which
    needs an eviction (victim True). The holder answers the snoop PENDING, and its write-line waits."""
    env = await bring_up(dut, seed)
    lines = set_lines(number)
    owned = lines[:NUM_WAYS]
    await own(env, HOLDER, owned)
    await spend_and_fill(env, HOLDER, LinePool(POOL_BASE))
    await env.clear_faults()
    target = lines[NUM_WAYS] if victim else owned[0]
    kind = "eviction" if victim else "request"
    wait = begin(env, f"{kind} waiting for a PENDING owner held behind its write-acks", OP_RD_SHARED, target)
    sent, wait["mark"], wait["count"] = await request(env, ASKER, OP_RD_SHARED, target)

    def answers_of_holder():
        return [(cycle, msg) for cycle, msg in srsp_of(env, HOLDER, sent) if msg.line in owned]

    await env.wait_for(lambda: answers_of_holder(), PROMPT_LIMIT, f"agent {HOLDER}'s snoop response")
    cycle, msg = answers_of_holder()[0]
    assert msg.pending, f"agent {HOLDER} answered RETURNED for {msg.line:#x}, which it owns"
    assert victim or msg.line == target, f"agent {HOLDER} was snooped for {msg.line:#x}, not {target:#x}"
    dut._log.info("%s of %#x: agent %d snooped for %#x, PENDING at %d", kind, target, HOLDER, msg.line, cycle)
    wait["first"], wait["last"] = cycle, cycle + SRSP_APPLIED
    if mode == "timeout":
        await ends_by_timeout(env, wait, "rsp", allowed=(HFC["STALE"],))
    else:
        await ends_in_time(env, wait, "rsp", ())


# H5: THE HOLDER'S OWN REQUESTS WAIT FOR ITS WRITE-LINES
async def owner_wait(dut, seed, number, count, behind):
    """The holder owns count lines of one set, its write entries are full of write-acks waiting for RSP
    credits, and it writes the lines back and asks for them again, so each request waits under H5 for a
    write-line that cannot be applied. The asker's request waits behind one of them on its line, or, with
    eight of them holding every way of the set, for a way."""
    env = await bring_up(dut, seed)
    lines = set_lines(number)
    owned = lines[:count]
    await own(env, HOLDER, owned)
    await spend_and_fill(env, HOLDER, LinePool(POOL_BASE))
    holder = env.cpu(HOLDER)
    writes = env.memory.counts["aw"]
    for line in owned:
        holder.write_back(line)
    for line in owned:
        ask(env, HOLDER, OP_RD_SHARED, line)
    await env.cycles(SETTLE)
    assert env.memory.counts["aw"] == writes, f"a write-line of agent {HOLDER} was written while an earlier one waited for a write entry"
    assert all(line in holder.outstanding for line in owned), f"agent {HOLDER}'s request was answered under H5"
    await env.clear_faults()
    target = owned[0] if behind == "line" else lines[NUM_WAYS]
    wait = begin(env, f"H5 wait with a request behind it on its {behind}", OP_RD_SHARED, target)
    sent, wait["mark"], wait["count"] = await request(env, ASKER, OP_RD_SHARED, target)
    wait["first"] = wait["last"] = sent
    await ends_by_timeout(env, wait, "rsp", allowed=(HFC["STALE"],))


# ANSWERS TO OTHERS WHILE THE HOLDER'S WRITE-ACKS WAIT
async def others_beside_held_write_acks(dut, seed):
    """The holder's write entries are full of write-acks waiting for RSP credits. The bridge's write-line with
    no bytes, its full-line write-line and another agent's read of a line the holder wrote are answered on
    time, since each waits only for memory."""
    env = await bring_up(dut, seed)
    pool = LinePool(POOL_BASE)
    holder = env.cpu(HOLDER)
    await spend_and_fill(env, HOLDER, pool)
    written = [line for _, line in holder.wr_pending][:CAP_SHARE]
    await env.clear_faults()
    since, mark = env.cycle, len(env.core.flit_log)
    lost = [len(d) for d in env.core.downs]
    bridge = env.bridge
    empty, full = pool.take(2)
    bridge.write(empty, line_data(0x61), 0, domain=1, ordered=False)
    bridge.write(full, line_data(0x62), FULL_MASK, domain=2, ordered=False)
    read = written[-1]
    sent, read_mark, count = await request(env, ASKER, OP_RD_SHARED, read)
    for _ in range(2 * PROMPT_LIMIT):
        if bridge.idle() and record(env, ASKER, OP_RD_SHARED, read, read_mark)["done"] is not None:
            break
        await env.step()
    acks = [r for r in answers(env.core, BRIDGE, start=mark) if r["kind"] == "ack"]
    read_done = record(env, ASKER, OP_RD_SHARED, read, read_mark)["done"]
    held = len(holder.wr_pending)
    codes = env.faults.codes(since)
    dut._log.info("with %d write-acks of agent %d waiting: the bridge's write-acks %s, agent %d's read of %#x "
                  "answered %s cycles after its flit", held, HOLDER,
                  [(hex(r["line"]), None if r["done"] is None else r["done"] - r["sent"]) for r in acks], ASKER, read,
                  None if read_done is None else read_done - sent)
    late = [c for c, a, ch, _ in env.core.flit_log[mark:] if a == HOLDER and ch == "rsp"]
    assert not late, f"an RSP flit reached agent {HOLDER} with no RSP credit at the home"
    give_back(env.core, HOLDER, "rsp")
    await env.wait_for(lambda: not holder.wr_pending, PROMPT_LIMIT, f"agent {HOLDER}'s write-acks")
    await env.finish()
    assert not codes, f"fault codes {codes} although nobody waited on agent {HOLDER}'s credits"
    assert links_lost(env, lost) == [0, 0, 0, 0], f"links lost {links_lost(env, lost)}"
    assert read_done is not None, f"agent {ASKER}'s read of {read:#x} waited for agent {HOLDER}'s write-acks"
    missing = [hex(r["line"]) for r in acks if r["done"] is None]
    assert len(acks) == 2 and not missing, \
        f"the bridge's write-acks of {missing or 'its write-lines'} waited for agent {HOLDER}'s RSP credits"


# WRITE CAP WITH WRITE-ACKS WAITING
async def write_cap(dut, seed):
    """The holder writes back one line more than its write cap and the write-acks that its answer queue
    and port hold, while it takes no RSP flit. The last write-line waits until the credits come back."""
    env = await bring_up(dut, seed)
    holder = env.cpu(HOLDER)
    spent = await spend(env, HOLDER, "rsp", LinePool(POOL_BASE))
    issued = env.memory.counts["aw"]
    for line in spent[:CAP_SHARE + ACK_ROOM + 1]:
        holder.write_back(line)
    await env.cycles(QUIET)
    written = env.memory.counts["aw"] - issued
    waiting = len(holder.wr_pending)
    give_back(env.core, HOLDER, "rsp")
    await env.wait_for(lambda: not holder.wr_pending, PROMPT_LIMIT, f"agent {HOLDER}'s write-acks")
    dut._log.info("write cap %d: %d of %d write-lines written while %d write-acks waited", CAP_SHARE, written,
                  CAP_SHARE + ACK_ROOM + 1, waiting)
    await env.finish()
    assert written == CAP_SHARE + ACK_ROOM, \
        f"{written} write-lines of agent {HOLDER} written with no write-ack sent, its write cap is {CAP_SHARE} " \
        f"and {ACK_ROOM} write-acks may wait beyond it"


# TESTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def line_wait_behind_held_read_data(dut):
    """Read-shared data held by DAT out credits with another agent's read-shared of the line behind it times out."""
    await line_wait(dut, 700, 0)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def way_wait_behind_held_read_data(dut):
    """Read-shared data of eight lines of a set held by DAT out credits; a read-shared of a ninth line times out."""
    await way_wait(dut, 701, "dato", OP_RD_SHARED, 1, "timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def way_wait_behind_held_grants(dut):
    """Grants of eight lines of a set held by RSP credits; a get-ownership of a ninth line times out."""
    await way_wait(dut, 702, "rsp", OP_GET_OWN, 2, "timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def way_wait_read_data_in_time(dut):
    """The read data case with the DAT out credits back halfway through the timeout: no fault."""
    await way_wait(dut, 703, "dato", OP_RD_SHARED, 3, "in_time")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def way_wait_grants_in_time(dut):
    """The grant case with the RSP credits back halfway through the timeout: no fault."""
    await way_wait(dut, 704, "rsp", OP_RD_UNIQUE, 4, "in_time")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def way_wait_timeout_off(dut):
    """SNP_TIMEOUT 0: the read-shared of a ninth line waits until the DAT out credits come back."""
    await way_wait(dut, 705, "dato", OP_RD_SHARED, 5, "off")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def victim_taken_while_holder_asks(dut):
    """The asker's victim V is asked for by the holder a few cycles later; the asker is answered at every offset."""
    await victim_race(dut, 714)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def ways_partly_held_no_fault(dut):
    """Requests that need no held way are answered, and held answers alone never time out."""
    await ways_partly_held(dut, 706)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def eviction_waits_for_pending_owner(dut):
    """An eviction for a ninth line of a set waits for the PENDING owner's write-line behind its write-acks."""
    await pending_owner(dut, 707, 7, True, "timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def eviction_waits_for_pending_owner_in_time(dut):
    """The eviction case with the RSP credits back halfway through the timeout: no fault."""
    await pending_owner(dut, 708, 8, True, "in_time")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def request_waits_for_pending_owner(dut):
    """A read-shared of an owned line waits for the PENDING owner's write-line behind its write-acks."""
    await pending_owner(dut, 709, 10, False, "timeout")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def h5_wait_with_request_behind(dut):
    """The owner's read-shared waits under H5 behind its own write-acks, with another agent's request behind it."""
    await owner_wait(dut, 710, 11, 1, "line")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def h5_waits_holding_every_way(dut):
    """Eight H5 waits of the owner hold every way of a set; another agent's request of a ninth line waits for a way."""
    await owner_wait(dut, 711, 12, NUM_WAYS, "way")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def others_answered_beside_held_write_acks(dut):
    """A write-line with no bytes, a full write-line and a read of a written line go on beside held write-acks."""
    await others_beside_held_write_acks(dut, 713)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_cap_holds_with_write_acks_waiting(dut):
    """A write-line past the write cap and the answer queue's room waits while write-acks wait."""
    await write_cap(dut, 712)
