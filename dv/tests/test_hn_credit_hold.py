import cocotb

from dv.env.hn_credits import LinePool, answers, capped_env, give_back, hold, home_holds
from dv.env.hn_ext import HFC
from dv.env.hn_scenarios import completed
from dv.model.hn_flit import LINE_BYTES, OP_GET_OWN, OP_GRANT, OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE

LIMIT_US = 200
CAP_SHARE = 8  # trackers and write entries per agent, so that the caps share them out
TICK_DIV = 1
SNP_TIMEOUT = 32  # ticks

# The wait is counted from the later request's flit on the REQ pins. We allow one tick either side, and
# 16 cycles for the request to reach its line behind the earlier one and for the fault to reach
# fault_event_o.
PIPELINE = 16
DROP_LIMIT = 40  # cycles from the fault event to the acknowledge falling
FINISH_LIMIT = 200  # cycles from the link-down to the later request's answer
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's requests
ALONE_WAIT = 1000  # cycles an answer waits with no later request of its line, over 30 timeouts
RETURN_LIMIT = 100  # cycles from the credits coming back to the waiting answer
WATCH = 3000  # cycles a failure watches the later request for

HOLDER, LATER, OTHER = 2, 3, 1
FORMS = {"rsp": (OP_GET_OWN, OP_RD_ONCE), "dato": (OP_RD_UNIQUE, OP_RD_SHARED)}


async def bring_up(dut, seed):
    return await capped_env(dut, seed, CAP_SHARE, SNP_TIMEOUT, TICK_DIV)


async def spend_credits(env, agent, pool, lines):
    """The agent stops returning credits of pool and asks until the home holds none of them."""
    cpu = env.cpu(agent)
    await env.wait_for(lambda: not env.ports[agent].owed[pool], 200, f"agent {agent}'s {pool} credits returned")
    hold(env.core, agent, pool)
    spent = 0
    while home_holds(env.core, agent, pool):
        line = lines.take()[0]
        count = len(cpu.completed)
        op = OP_GET_OWN if pool == "rsp" else OP_RD_ONCE
        assert cpu.request(op, line, new_data=bytes(LINE_BYTES) if op == OP_GET_OWN else None)
        await completed(env, cpu, op, line, count)
        spent += 1
    return spent


def sent_at(env, agent, op, line, start):
    found = [r["sent"] for r in answers(env.core, agent, start=start) if r["op"] == op and r["line"] == line]
    assert found, f"no {op} of {line:#x} from agent {agent} on the REQ pins"
    return found[0]


async def flit_out(env, agent, op, line, start):
    await env.wait_for(lambda: [r for r in answers(env.core, agent, start=start) if r["line"] == line], 100,
                       f"agent {agent}'s request of {line:#x} on the REQ pins")
    return sent_at(env, agent, op, line, start)


def answered(env, agent, op, line, start):
    found = [r["done"] for r in answers(env.core, agent, start=start) if r["op"] == op and r["line"] == line]
    return found[0] if found else None


# A LATER REQUEST BEHIND A HELD ANSWER
async def later_request(dut, seed, pool):
    """The holder's answer waits for its credit while another agent's request of the line waits behind it."""
    first_op, later_op = FORMS[pool]
    env = await bring_up(dut, seed)
    lines = LinePool(0x500_0000)
    holder, later = env.cpu(HOLDER), env.cpu(LATER)
    spent = await spend_credits(env, HOLDER, pool, lines)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    ups = len(env.core.ups[HOLDER])
    line = lines.take()[0]

    start = len(env.core.flit_log)
    assert holder.request(first_op, line, new_data=bytes([0xA5]) * LINE_BYTES if first_op == OP_GET_OWN else None)
    first_sent = await flit_out(env, HOLDER, first_op, line, start)
    await env.cycles(100)
    assert line in holder.outstanding, f"agent {HOLDER}'s answer left with no {pool} credit at the home"
    count = len(later.completed)
    assert later.request(later_op, line)
    later_sent = await flit_out(env, LATER, later_op, line, start)
    dut._log.info("agent %d spent %d answers of %s credits, asked for %#x at %d; agent %d asked at %d", HOLDER,
                  spent, pool, line, first_sent, LATER, later_sent)

    # Timed like a snoop, from the first tick at which both wait
    earliest = later_sent + (SNP_TIMEOUT - 1) * TICK_DIV
    latest = later_sent + (SNP_TIMEOUT + 1) * TICK_DIV + PIPELINE
    code = HFC["SNP_TIMEOUT"]
    while env.faults.first(code, later_sent) is None and env.cycle <= latest:
        await env.step()
    seen = env.faults.first(code, later_sent)
    if seen is None:
        # Watch on for a while, so that the failure says what became of the later request.
        while env.cycle < later_sent + WATCH and answered(env, LATER, later_op, line, start) is None:
            await env.step()
        done = answered(env, LATER, later_op, line, start)
        state = f"answered at {done}" if done else f"unanswered {env.cycle - later_sent} cycles after it was sent"
        raise AssertionError(f"no HFC_SNP_TIMEOUT within {latest - later_sent} cycles of agent {LATER}'s request "
                             f"({SNP_TIMEOUT} ticks plus one and {PIPELINE} cycles); agent {LATER}'s request is "
                             f"{state}, agent {HOLDER}'s answer waits: {line in holder.outstanding}, faults seen "
                             f"{env.faults.codes(first_sent)}, links lost "
                             f"{[len(d) - n for d, n in zip(env.core.downs, lost)]}")
    dut._log.info("HFC_SNP_TIMEOUT at %d, %d cycles after agent %d's request", seen, seen - later_sent, LATER)
    assert seen >= earliest, f"HFC_SNP_TIMEOUT at {seen}, before {SNP_TIMEOUT - 1} ticks from {later_sent}"
    await env.wait_for(lambda: len(env.core.downs[HOLDER]) > lost[HOLDER], DROP_LIMIT,
                       f"agent {HOLDER}'s link taken down after the timeout")
    down = env.core.downs[HOLDER][lost[HOLDER]][0]
    give_back(env.core, HOLDER, pool)
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | HOLDER << 8 | code, \
        f"FAULT_FIRST {first:#x}, expected code {code} with index {HOLDER}"
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after HFC_SNP_TIMEOUT"
    codes = env.faults.codes(first_sent)
    assert set(codes) == {code}, f"fault codes {codes}, only HFC_SNP_TIMEOUT expected"

    # The later request runs on the line, and the held answer never leaves.
    got = await completed(env, later, later_op, line, count, limit=FINISH_LIMIT)
    done = answered(env, LATER, later_op, line, start)
    dut._log.info("agent %d down at %d, agent %d answered at %d", HOLDER, down, LATER, done)
    assert done >= down, f"agent {LATER} answered at {done}, before agent {HOLDER}'s link went down at {down}"
    assert got == env.core.initial(line), f"agent {LATER} read other bytes than memory's for {line:#x}"
    late = [cycle for cycle, _, msg in env.core.flits("rsp", agent=HOLDER, since=first_sent)
            if msg.op == OP_GRANT and msg.line == line]
    late += [cycle for cycle, _, _ in env.core.flits("dato", agent=HOLDER, since=first_sent)]
    assert not late, f"agent {HOLDER} got its answer at {late} although its request ended at the link-down"
    others = [len(d) - n for a, (d, n) in enumerate(zip(env.core.downs, lost)) if a != HOLDER]
    assert others == [0, 0, 0], f"other agents lost their links {others} times"

    await env.wait_for(lambda: len(env.core.ups[HOLDER]) > ups and env.ports[HOLDER].up, LINK_LIMIT,
                       f"agent {HOLDER} back up")
    await env.clear_faults()
    await env.finish()


# A HELD ANSWER WITH NOTHING BEHIND IT
async def answer_alone(dut, seed, pool):
    """With no later request of its line the answer waits for its credit without bound, delaying nobody else."""
    first_op, _ = FORMS[pool]
    env = await bring_up(dut, seed)
    lines = LinePool(0x540_0000)
    holder, other = env.cpu(HOLDER), env.cpu(OTHER)
    await spend_credits(env, HOLDER, pool, lines)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    line = lines.take()[0]
    start = len(env.core.flit_log)
    assert holder.request(first_op, line, new_data=bytes([0x5A]) * LINE_BYTES if first_op == OP_GET_OWN else None)
    first_sent = await flit_out(env, HOLDER, first_op, line, start)

    # Another agent's requests of other lines go on meanwhile.
    for number in range(ALONE_WAIT // 100):
        count = len(other.completed)
        target = lines.take()[0]
        op = OP_RD_SHARED if number % 2 else OP_GET_OWN
        assert other.request(op, target, new_data=None if number % 2 else bytes([number]) * LINE_BYTES)
        await completed(env, other, op, target, count, limit=100)
        await env.cycles(50)
    await env.wait_for(lambda: env.cycle >= first_sent + ALONE_WAIT, ALONE_WAIT, "the wait")
    assert line in holder.outstanding, f"agent {HOLDER}'s answer left with no {pool} credit at the home"
    codes = env.faults.codes(first_sent)
    assert not codes, f"fault codes {codes} while an answer waited with no later request of its line"
    dropped = [len(d) - n for d, n in zip(env.core.downs, lost)]
    assert dropped == [0, 0, 0, 0], f"links lost {dropped} while an answer waited with no later request"

    returned = env.cycle
    count = len(holder.completed)
    give_back(env.core, HOLDER, pool)
    await completed(env, holder, first_op, line, count, limit=RETURN_LIMIT)
    done = answered(env, HOLDER, first_op, line, start)
    dut._log.info("agent %d's answer waited from %d and left at %d, %d cycles after its credits came back",
                  HOLDER, first_sent, done, done - returned)
    await env.finish()


# NO TIMEOUT
async def timeout_off(dut, seed, pool):
    """With SNP_TIMEOUT 0 a later request of the line waits behind the held answer until the credits return."""
    first_op, later_op = FORMS[pool]
    env = await bring_up(dut, seed)
    await env.set_reg("SNP_TIMEOUT", 0)
    lines = LinePool(0x580_0000)
    holder, later = env.cpu(HOLDER), env.cpu(LATER)
    await spend_credits(env, HOLDER, pool, lines)
    await env.clear_faults()
    lost = [len(downs) for downs in env.core.downs]
    line = lines.take()[0]
    start = len(env.core.flit_log)
    assert holder.request(first_op, line, new_data=bytes([0x3C]) * LINE_BYTES if first_op == OP_GET_OWN else None)
    first_sent = await flit_out(env, HOLDER, first_op, line, start)
    await env.cycles(100)
    count = len(later.completed)
    assert later.request(later_op, line)
    later_sent = await flit_out(env, LATER, later_op, line, start)
    await env.wait_for(lambda: env.cycle >= later_sent + ALONE_WAIT, ALONE_WAIT + 1, "the wait")
    codes = env.faults.codes(first_sent)
    assert not codes, f"fault codes {codes} with SNP_TIMEOUT 0"
    dropped = [len(d) - n for d, n in zip(env.core.downs, lost)]
    assert dropped == [0, 0, 0, 0], f"links lost {dropped} with SNP_TIMEOUT 0"
    assert line in holder.outstanding and line in later.outstanding, \
        f"an answer left while agent {HOLDER} held its {pool} credits and the later request waited behind it"

    returned = env.cycle
    give_back(env.core, HOLDER, pool)
    await completed(env, later, later_op, line, count, limit=RETURN_LIMIT + FINISH_LIMIT)
    first_done = answered(env, HOLDER, first_op, line, start)
    later_done = answered(env, LATER, later_op, line, start)
    dut._log.info("SNP_TIMEOUT 0: agent %d answered at %d and agent %d at %d after the credits came back at %d",
                  HOLDER, first_done, LATER, later_done, returned)
    assert first_done is not None and first_done <= later_done, \
        f"agent {LATER} answered at {later_done}, before agent {HOLDER}'s earlier request of the line ({first_done})"
    await env.finish()


# TESTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_held_with_later_read(dut):
    """A grant held by RSP credits with another agent's read-once behind it times out like a snoop."""
    await later_request(dut, 401, "rsp")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def data_held_with_later_read(dut):
    """Read-unique data held by DAT out credits with another agent's read-shared behind it times out."""
    await later_request(dut, 402, "dato")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_held_alone(dut):
    """A grant held by RSP credits with no later request of its line waits and leaves with the credits."""
    await answer_alone(dut, 403, "rsp")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def data_held_alone(dut):
    """Read-unique data held by DAT out credits with no later request of its line waits and leaves."""
    await answer_alone(dut, 404, "dato")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_held_timeout_off(dut):
    """SNP_TIMEOUT 0: a read-once behind a grant held by RSP credits waits until the credits return."""
    await timeout_off(dut, 405, "rsp")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def data_held_timeout_off(dut):
    """SNP_TIMEOUT 0: a read-shared behind read-unique data held by DAT out credits waits until they return."""
    await timeout_off(dut, 406, "dato")
