import random

import cocotb

from dv.env.hn_credits import LinePool, answers, capped_env, first_snoop, give_back, hold, home_holds
from dv.env.hn_ext import FAULT_LIMIT, HFC
from dv.env.hn_scenarios import completed
from dv.model.hn_flit import LINE_BYTES, OP_GET_OWN, OP_RD_ONCE, OP_RD_SHARED, OP_WR_ACK, OP_WR_LINE

LIMIT_US = 200
CAP_SHARE = 8  # trackers and write entries per agent
ACK_ROOM = 5  # write-acks that the agent's answer queue and port hold beyond its write entries
APPLIED = CAP_SHARE + ACK_ROOM  # write-lines applied while no write-ack can leave
TICK_DIV = 1
SNP_TIMEOUT = 32  # ticks

HELD_LINE = 0x550_0000
BACK_BASE = 0x540_0000
BACK_LINES = 24
SPEND_BASE = 0x541_0000

# The count starts once its last condition holds. That is no earlier than the cycle at which the
# condition shows on the pins, and no later than the snoop response's application (its SRSP credit
# comes back 4 cycles after the pins) or the later request's decision (a get-ownership needing no
# snoop is granted 12 cycles after its flit). We allow one tick either side for the prescaler's phase
# and 16 cycles for the fault report.
APPLY = 4
DECIDE = 12

# Watchdogs and waits of the testbench, which the specification gives no figure for
SETTLE_LIMIT = 1000  # cycles for the owner's first write-lines to reach memory
SETTLE = 370  # cycles from the first write-back to the next request, for the held state to settle
SNOOP_LIMIT = 100  # cycles from the later request's flit to the snoop of the owner
ANSWER_LIMIT = 40  # cycles from the snoop to the owner's response on the SRSP pins
DROP_LIMIT = 40  # cycles from the fault event to the acknowledge falling
FINISH_LIMIT = 200  # cycles from the link-down to the waiting request's answer
DRAIN_LIMIT = 2000  # cycles from the credits coming back to the waiting request's answer
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's requests
WATCH = 3000  # cycles a failure or the run with no timeout watches the waiting request for
CAP_WATCH = 600  # cycles after the held state settles in which no further write-line may be applied
GIVE_AFTER = 4  # cycles from the PENDING response to the credits coming back, well inside the count
H5_SETTLE = 50  # cycles between the owner's own read-shared and the later request



# SET-UP
async def bring_up(dut, seed, snp_timeout=SNP_TIMEOUT):
    return await capped_env(dut, seed, CAP_SHARE, snp_timeout, TICK_DIV, bridge=False)


async def own(env, cpu, line, data):
    count = len(cpu.completed)
    assert cpu.request(OP_GET_OWN, line, new_data=data)
    await completed(env, cpu, OP_GET_OWN, line, count, limit=200)


def back_lines():
    return [BACK_BASE + LINE_BYTES * number for number in range(BACK_LINES)]


async def held_owner(env, owner, seed, write_back_held=False):
    """The owner holds the held line and the back lines dirty, spends its RSP credits and writes the
    back lines back, so that its write entries fill with write-acks that wait for credits.

    Returns the owner's data of the held line and of each back line.
    """
    rng = random.Random(seed)
    cpu = env.cpu(owner)
    held_data = rng.randbytes(LINE_BYTES)
    back_data = [rng.randbytes(LINE_BYTES) for _ in back_lines()]
    await own(env, cpu, HELD_LINE, held_data)
    for line, data in zip(back_lines(), back_data):
        await own(env, cpu, line, data)

    # Spend the RSP credits
    await env.wait_for(lambda: not env.ports[owner].owed["rsp"], 200, f"agent {owner}'s RSP credits returned")
    hold(env.core, owner, "rsp")
    spend = LinePool(SPEND_BASE)
    spent = 0
    while home_holds(env.core, owner, "rsp"):
        await own(env, cpu, spend.take()[0], bytes(LINE_BYTES))
        spent += 1

    # Write the back lines back, one write-line per cycle
    since = env.cycle
    b_seen = len(env.core.handshakes["b"])
    for line in back_lines():
        cpu.write_back(line)
    if write_back_held:
        cpu.write_back(HELD_LINE)
    await env.wait_for(lambda: len(env.core.handshakes["b"]) - b_seen >= CAP_SHARE, SETTLE_LIMIT,
                       f"memory writes of agent {owner}'s first {CAP_SHARE} write-lines")
    await env.wait_for(lambda: env.cycle >= since + SETTLE, SETTLE + 1, "the held state")
    acks = [cycle for cycle, _, _ in env.core.flits("rsp", agent=owner, op=OP_WR_ACK, since=since)]
    assert not acks, f"agent {owner} got write-acks at {acks} with no RSP credit at the home"
    assert home_holds(env.core, owner, "rsp") == 0
    env.log.info("agent %d spent %d RSP credits on grants, has %d write-lines awaiting write-acks and %d of them on "
                 "the REQ pins, and %d of them have a memory write", owner, spent, len(cpu.wr_pending),
                 len(env.core.flits("req", agent=owner, op=OP_WR_LINE, since=since)), written_back(env))
    return held_data, back_data


# PIN RECORDS
def written_back(env):
    return len([write for write in env.core.model.writes if write.line in back_lines()])


async def flit_out(env, agent, op, line, start):
    def found():
        return [r["sent"] for r in answers(env.core, agent, start=start) if r["op"] == op and r["line"] == line]

    await env.wait_for(found, 100, f"agent {agent}'s request of {line:#x} on the REQ pins")
    return found()[0]


def answered(env, agent, op, line, start):
    found = [r["done"] for r in answers(env.core, agent, start=start) if r["op"] == op and r["line"] == line]
    return found[0] if found else None


def held_write_sent(env, owner, since=0):
    found = env.core.flits("req", agent=owner, op=OP_WR_LINE, line=HELD_LINE, since=since)
    return found[0][0] if found else None


async def pending_answer(env, owner, requester, since):
    """Cycle of the owner's snoop of the held line and of its PENDING response on the SRSP pins."""
    await env.wait_for(lambda: first_snoop(env.core, owner, HELD_LINE, since) is not None, SNOOP_LIMIT,
                       f"snoop of agent {owner} for agent {requester}'s request")
    snoop = first_snoop(env.core, owner, HELD_LINE, since)

    def responses():
        return env.core.flits("srsp", agent=owner, line=HELD_LINE, since=snoop)

    await env.wait_for(responses, ANSWER_LIMIT, f"agent {owner}'s snoop response")
    cycle, _, msg = responses()[0]
    assert msg.pending, f"agent {owner} answered RETURNED for a line it holds dirty"
    return snoop, cycle


def new_data_for(op):
    return bytes([0xC3]) * LINE_BYTES if op == OP_GET_OWN else None


def links_lost(env, before):
    return [len(downs) - count for downs, count in zip(env.core.downs, before)]


# THE TIMEOUT AND WHAT FOLLOWS IT
async def expect_timeout(env, owner, requester, op, start, count, counted_from, lead, watch_from):
    """Waits for HFC_SNP_TIMEOUT naming the owner and checks the owner's link-down and the requester's
    answer, its count-th completion."""
    code = HFC["SNP_TIMEOUT"]
    earliest = counted_from + (SNP_TIMEOUT - 1) * TICK_DIV
    latest = counted_from + lead + (SNP_TIMEOUT + 1) * TICK_DIV + FAULT_LIMIT
    requester_cpu = env.cpu(requester)
    while env.faults.first(code, counted_from) is None and env.cycle <= latest:
        await env.step()
    seen = env.faults.first(code, counted_from)
    if seen is None:
        # Watch on, so that the failure says what became of the waiting request.
        while env.cycle < watch_from + WATCH and answered(env, requester, op, HELD_LINE, start) is None:
            await env.step()
        done = answered(env, requester, op, HELD_LINE, start)
        state = f"answered at {done}" if done else f"unanswered {env.cycle - watch_from} cycles after its flit"
        written = held_write_sent(env, owner)
        raise AssertionError(
            f"no HFC_SNP_TIMEOUT by cycle {latest}, {latest - counted_from} cycles after cycle {counted_from} "
            f"({SNP_TIMEOUT} ticks plus one, {lead} cycles to the count's start and {FAULT_LIMIT} to the report); "
            f"agent {requester}'s request is {state}, agent {owner}'s write-line of {HELD_LINE:#x} "
            f"{'on the REQ pins at ' + str(written) if written else 'never on the REQ pins'}, agent {owner} awaits "
            f"{len(env.cpu(owner).wr_pending)} write-acks, faults seen {env.faults.codes(watch_from)}")
    env.log.info("HFC_SNP_TIMEOUT at %d, %d cycles after %d", seen, seen - counted_from, counted_from)
    assert seen >= earliest, f"HFC_SNP_TIMEOUT at {seen}, before {SNP_TIMEOUT - 1} ticks from {counted_from}"

    downs = len(env.core.downs[owner])
    await env.wait_for(lambda: len(env.core.downs[owner]) > downs, DROP_LIMIT,
                       f"agent {owner}'s link taken down after the timeout")
    down = env.core.downs[owner][downs][0]
    give_back(env.core, owner, "rsp")
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | owner << 8 | code, \
        f"FAULT_FIRST {first:#x}, expected code {code} with index {owner}"
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after HFC_SNP_TIMEOUT"

    got = await completed(env, requester_cpu, op, HELD_LINE, count, limit=FINISH_LIMIT)
    done = answered(env, requester, op, HELD_LINE, start)
    assert done >= down, f"agent {requester} answered at {done}, before agent {owner}'s link went down at {down}"
    if op != OP_GET_OWN:
        # The owner's write-line of the line waits behind write-lines that were never admitted, so it
        # is not applied when the link goes down and is discarded with them.
        assert got == env.core.initial(HELD_LINE), \
            f"agent {requester} read other bytes than memory's for {HELD_LINE:#x}"
    env.log.info("agent %d down at %d, agent %d answered at %d", owner, down, requester, done)


async def back_up_and_finish(env, owner, back_data, applied):
    ups = env.core.ups[owner][-1] if env.core.ups[owner] else None
    await env.wait_for(lambda: env.ports[owner].up and env.core.ups[owner][-1] != ups, LINK_LIMIT,
                       f"agent {owner} back up")
    await env.clear_faults()
    await env.finish()
    for number, (line, data) in enumerate(zip(back_lines(), back_data)):
        # Only the write-lines that WR_CAP and the answer queue let in were applied before the link
        # went down.
        expected = data if number < applied else env.core.initial(line)
        kind = "written" if number < applied else f"discarded, since only {applied} could be applied"
        assert env.memory.line(line) == expected, f"write-line {number} of {line:#x} should have been {kind}"


# WRITE CAP WITH THE WRITE-ACKS HELD
async def write_cap_held(dut, seed, owner):
    """An agent whose write-acks wait for RSP credits keeps its WR_CAP write entries and the write-acks
    that its answer queue and port hold, so only that many of its write-lines are applied and only
    their release-class credits come back."""
    env = await bring_up(dut, seed)
    port = env.ports[owner]
    granted = port.pulses["rel"]
    await held_owner(env, owner, seed)
    await env.cycles(CAP_WATCH)
    written = written_back(env)
    returned = port.pulses["rel"] - granted
    dut._log.info("agent %d's write-acks held: %d write-lines with a memory write, %d release-class credits back",
                  owner, written, returned)
    assert written == APPLIED, \
        f"{written} of agent {owner}'s write-lines reached memory while none of their write-acks could leave, " \
        f"WR_CAP is {CAP_SHARE} and {ACK_ROOM} write-acks may wait beyond it"
    assert returned == APPLIED, \
        f"{returned} release-class credits came back to agent {owner} for {APPLIED} write-lines that could be applied"
    give_back(env.core, owner, "rsp")
    await env.finish()


# A REQUEST WAITING FOR A PENDING OWNER
async def pending_owner(dut, seed, owner, requester, op):
    """The owner answers PENDING with its write-line held behind write-acks that wait for RSP credits."""
    env = await bring_up(dut, seed)
    _, back_data = await held_owner(env, owner, seed)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    start = len(env.core.flit_log)
    requester_cpu = env.cpu(requester)
    count = len(requester_cpu.completed)
    assert requester_cpu.request(op, HELD_LINE, new_data=new_data_for(op))
    sent = await flit_out(env, requester, op, HELD_LINE, start)
    snoop, pending = await pending_answer(env, owner, requester, sent)
    dut._log.info("agent %d asked at %d, agent %d snooped at %d and answered PENDING at %d", requester, sent, owner,
                  snoop, pending)

    await expect_timeout(env, owner, requester, op, start, count, pending, APPLY, sent)
    codes = env.faults.codes(sent)
    assert codes == [HFC["SNP_TIMEOUT"]], f"fault codes {codes}, one HFC_SNP_TIMEOUT expected"
    others = [number for a, number in enumerate(links_lost(env, lost)) if a != owner]
    assert others == [0, 0, 0], f"other agents lost their links {others} times"
    await back_up_and_finish(env, owner, back_data, APPLIED)


# CREDITS BACK BEFORE THE COUNT ENDS
async def credits_back(dut, seed, owner, requester):
    """The owner returns its RSP credits before the count ends, so its write-line is applied instead."""
    op = OP_RD_SHARED
    env = await bring_up(dut, seed)
    held_data, _ = await held_owner(env, owner, seed)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    start = len(env.core.flit_log)
    requester_cpu = env.cpu(requester)
    count = len(requester_cpu.completed)
    assert requester_cpu.request(op, HELD_LINE)
    sent = await flit_out(env, requester, op, HELD_LINE, start)
    _, pending = await pending_answer(env, owner, requester, sent)
    await env.wait_for(lambda: env.cycle >= pending + GIVE_AFTER, GIVE_AFTER + 1, "the credit return")
    returned = env.cycle
    give_back(env.core, owner, "rsp")

    got = await completed(env, requester_cpu, op, HELD_LINE, count, limit=DRAIN_LIMIT)
    done = answered(env, requester, op, HELD_LINE, start)
    written = held_write_sent(env, owner, sent)
    dut._log.info("agent %d's credits back at %d, its write-line of %#x on the pins at %s, agent %d answered at %d",
                  owner, returned, HELD_LINE, written, requester, done)
    latest = pending + APPLY + (SNP_TIMEOUT + 1) * TICK_DIV + FAULT_LIMIT
    await env.wait_for(lambda: env.cycle > latest, max(latest - env.cycle, 0) + 1, "the end of the count")
    codes = env.faults.codes(sent)
    assert not codes, f"fault codes {codes} although agent {owner}'s credits came back before the count ended"
    assert links_lost(env, lost) == [0, 0, 0, 0], f"links lost {links_lost(env, lost)}"
    assert written is not None and done > written, \
        f"agent {requester} answered at {done}, agent {owner}'s write-line of the line was on the pins at {written}"
    assert got == held_data, f"agent {requester} did not read agent {owner}'s write-line of {HELD_LINE:#x}"
    await env.finish()


# NO TIMEOUT
async def timeout_off(dut, seed, owner, requester):
    """With SNP_TIMEOUT 0 the request waits for the owner's write-line until the credits come back."""
    op = OP_RD_SHARED
    env = await bring_up(dut, seed, snp_timeout=0)
    held_data, _ = await held_owner(env, owner, seed)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    start = len(env.core.flit_log)
    requester_cpu = env.cpu(requester)
    count = len(requester_cpu.completed)
    assert requester_cpu.request(op, HELD_LINE)
    sent = await flit_out(env, requester, op, HELD_LINE, start)
    await pending_answer(env, owner, requester, sent)
    await env.wait_for(lambda: env.cycle >= sent + WATCH, WATCH + 1, "the wait")
    codes = env.faults.codes(sent)
    assert not codes, f"fault codes {codes} with SNP_TIMEOUT 0"
    assert links_lost(env, lost) == [0, 0, 0, 0], f"links lost {links_lost(env, lost)} with SNP_TIMEOUT 0"
    assert HELD_LINE in requester_cpu.outstanding, \
        f"agent {requester} was answered while agent {owner}'s write-line of the line could not be applied"

    returned = env.cycle
    give_back(env.core, owner, "rsp")
    got = await completed(env, requester_cpu, op, HELD_LINE, count, limit=DRAIN_LIMIT)
    done = answered(env, requester, op, HELD_LINE, start)
    dut._log.info("SNP_TIMEOUT 0: credits back at %d, agent %d answered at %d", returned, requester, done)
    assert got == held_data, f"agent {requester} did not read agent {owner}'s write-line of {HELD_LINE:#x}"
    await env.finish()


# AN H5 WAIT OF THE OWNER ITSELF
async def own_read_held(dut, seed, owner, requester):
    """The owner's read-shared of its line waits under H5 for its own write-line, held behind its
    write-acks, while another agent's request of the line waits behind it."""
    op = OP_RD_SHARED
    env = await bring_up(dut, seed)
    _, back_data = await held_owner(env, owner, seed, write_back_held=True)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    start = len(env.core.flit_log)
    owner_cpu, requester_cpu = env.cpu(owner), env.cpu(requester)
    assert owner_cpu.request(op, HELD_LINE)
    own_sent = await flit_out(env, owner, op, HELD_LINE, start)
    await env.cycles(H5_SETTLE)
    assert HELD_LINE in owner_cpu.outstanding, f"agent {owner}'s read-shared was answered ahead of its write-line"
    count = len(requester_cpu.completed)
    assert requester_cpu.request(op, HELD_LINE)
    sent = await flit_out(env, requester, op, HELD_LINE, start)
    dut._log.info("agent %d asked for its own line at %d, agent %d asked at %d", owner, own_sent, requester, sent)

    await expect_timeout(env, owner, requester, op, start, count, sent, DECIDE, sent)
    codes = env.faults.codes(own_sent)
    assert codes == [HFC["SNP_TIMEOUT"]], f"fault codes {codes}, one HFC_SNP_TIMEOUT expected"
    others = [number for a, number in enumerate(links_lost(env, lost)) if a != owner]
    assert others == [0, 0, 0], f"other agents lost their links {others} times"
    late = [cycle for cycle, _, _ in env.core.flits("dato", agent=owner, since=own_sent)]
    assert not late, f"agent {owner} got data at {late} for a read-shared that ended at its link-down"
    await back_up_and_finish(env, owner, back_data, APPLIED)


# TESTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_cap_with_acks_held(dut):
    """With its write-acks held for RSP credits an agent has only WR_CAP write-lines applied."""
    await write_cap_held(dut, 700, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_read_shared(dut):
    """A read-shared waiting for a PENDING owner whose write-acks wait for RSP credits times out."""
    await pending_owner(dut, 701, 1, 0, OP_RD_SHARED)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_read_once(dut):
    """A read-once waiting for a PENDING owner whose write-acks wait for RSP credits times out."""
    await pending_owner(dut, 702, 1, 0, OP_RD_ONCE)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_get_own(dut):
    """A get-ownership waiting for a PENDING owner whose write-acks wait for RSP credits times out."""
    await pending_owner(dut, 703, 1, 0, OP_GET_OWN)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_other_pair(dut):
    """The same wait with the owner on agent 3 and the requester on agent 2."""
    await pending_owner(dut, 704, 3, 2, OP_RD_SHARED)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_credits_back(dut):
    """RSP credits back before the count ends: no fault, and the read returns the owner's write-line."""
    await credits_back(dut, 705, 1, 0)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pending_owner_timeout_off(dut):
    """SNP_TIMEOUT 0: the read waits for the PENDING owner until its RSP credits come back."""
    await timeout_off(dut, 706, 1, 0)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def own_read_held_by_write_acks(dut):
    """An H5 wait on the owner's own write-line, held behind its write-acks, with a later request behind it."""
    await own_read_held(dut, 707, 1, 0)
