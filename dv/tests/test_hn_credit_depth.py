import cocotb

from dv.env.hn_credit_depth import (
    burst,
    gifts_left,
    give,
    grant_delays,
    read_figures,
    read_stream,
    reseed,
    settle,
    settled_within,
    snoop_delays,
    spread,
)
from dv.env.hn_credits import LinePool, answers, figures, give_back, hold, home_holds
from dv.env.hn_ext import FAULT_LIMIT, HFC, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import completed, quiet_cpus
from dv.model.hn_flit import OP_GET_OWN, OP_RD_ONCE, OP_RD_SHARED

LIMIT_US = 400

# TIMEOUT SET-UP
TICK_DIV = 32
SNP_TIMEOUT = 40  # ticks, so a snoop held back times out 1,248 to 1,312 cycles after it is due
TRK_SHARE = 8  # trackers per agent, so that requests waiting on the held agent keep to their own agent

# BOUNDS
SNOOP_SLACK = 4  # cycles a snoop to a well-behaved agent may lose against the same burst with nobody holding
GRANT_SLACK = 8  # the same for the grants of requests that snoop only well-behaved agents
READ_SLACK = 8  # cycles a read's mean latency may lose, and twice this its worst one
RATE_FLOOR = 0.9  # share of the well-behaved run's read data rate that must still be reached
ROUND_LIMIT = 1000  # cycles the others' requests of one round are given before they count as stopped
DECIDE_LIMIT = 100  # cycles from a request of the first burst on the REQ pins to its snoops being due
FINISH_LIMIT = 200  # cycles from the held agent's link-down to the end of the requests that waited on it
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's requests
SHARE_LIMIT = 3000

CALM = {"credit_stall": 0.0, "send_stall": 0.0, "mem_ready_stall": 0.0, "mem_valid_stall": 0.0, "interleave": 0.0}
STALLED = {"credit_stall": 0.3, "send_stall": 0.1, "mem_ready_stall": 0.3, "mem_valid_stall": 0.3, "interleave": 0.2}
STALLED_SLACK = 2  # slack factor with random memory and credit stalls, whose sample varies more

SNP_HELD = 1
DATO_HELD = 3
SNP_GIFT = 3  # SNP credits the held agent returns before the third burst, so its queue empties part way
REFILL_WAIT = 40  # cycles for the requests that the returned credits free to end before the third burst
DATO_GIFTS = (1, 2, 2)  # DAT out credits let through before the first read round and amid the later ones
READS_PER_ROUND = 36
READ_GAP = 2  # cycles between the others' reads, so that their data takes most of the DAT out slots
HELD_READS = 3  # reads of the held agent sent among the others' reads in each round


async def bring_up(dut, seed, options):
    env = ExtEnv(dut, seed=seed, **options)
    await env.start()
    quiet_cpus(env)
    for a in range(len(env.ports)):
        await env.write(TRK_CAP_BASE + 4 * a, TRK_SHARE)
    return env


# SNP HELD WITH MORE SNOOPS DUE THAN THE QUEUE HOLDS
class SnoopPlan:
    """Lines of one round of bursts, and which agents share them before the bursts.

    The first burst gives agent 1 twelve snoops from the trackers of three agents at once, among
    fifteen snoops of agents 2 and 3. The second and third bursts snoop only agents 2 and 3, each
    agent keeping the four trackers that its requests waiting on agent 1 leave free.
    """

    def __init__(self, pool):
        take = pool.take
        only_1, with_2, with_3 = take(9), take(2), take(1)
        only_2, only_3 = take(6), take(6)
        self.first = [
            (0, only_1[0], (1,)), (0, only_2[0], (2,)), (0, only_1[1], (1,)), (0, only_3[0], (3,)),
            (0, with_3[0], (1, 3)), (0, only_2[1], (2,)), (0, only_1[2], (1,)), (0, only_3[1], (3,)),
            (2, only_1[3], (1,)), (2, only_3[2], (3,)), (2, only_1[4], (1,)), (2, only_3[3], (3,)),
            (2, only_1[5], (1,)), (2, only_3[4], (3,)), (2, only_1[6], (1,)), (2, only_3[5], (3,)),
            (3, only_2[2], (2,)), (3, only_1[7], (1,)), (3, with_2[0], (1, 2)), (3, only_2[3], (2,)),
            (3, only_1[8], (1,)), (3, only_2[4], (2,)), (3, with_2[1], (1, 2)), (3, only_2[5], (2,)),
        ]
        self.later = [self._others(take) for _ in range(2)]
        self.shared = {1: only_1 + with_2 + with_3, 2: with_2 + only_2, 3: with_3 + only_3}
        for requests in self.later:
            for _, line, sharers in requests:
                self.shared[sharers[0]].append(line)
        self.waiting = {line for _, line, sharers in self.first if SNP_HELD in sharers}

    @staticmethod
    def _others(take):
        to_2, to_3 = take(6), take(6)
        return [(0, to_2[0], (2,)), (0, to_3[0], (3,)), (0, to_2[1], (2,)), (0, to_3[1], (3,)),
                (2, to_3[2], (3,)), (2, to_3[3], (3,)), (2, to_3[4], (3,)), (2, to_3[5], (3,)),
                (3, to_2[2], (2,)), (3, to_2[3], (2,)), (3, to_2[4], (2,)), (3, to_2[5], (2,))]


async def share(env, lines_of):
    for agent, lines in lines_of.items():
        for line in lines:
            assert env.cpu(agent).request(OP_RD_SHARED, line), f"agent {agent} could not share {line:#x}"
    await settle(env, list(lines_of), SHARE_LIMIT)


async def refill(env):
    """The held agent returns a few SNP credits, and its queue takes as many of the snoops still due."""
    since = env.cycle
    give(env.core, SNP_HELD, "snp", SNP_GIFT)
    sent = await settled_within(env, (), ROUND_LIMIT, until=lambda: len(
        env.core.flits("snp", agent=SNP_HELD, since=since)) >= SNP_GIFT)
    await env.cycles(REFILL_WAIT)
    return [] if sent else [f"{SNP_GIFT} returned credits: no {SNP_GIFT} snoops sent to agent {SNP_HELD} within "
                            f"{ROUND_LIMIT} cycles"]


async def snoop_round(env, plan, held):
    """The three bursts of plan; returns the snoop delays of agents 2 and 3, their grants, and any stop.

    The round ends at the first burst that the other agents do not finish within ROUND_LIMIT, which
    is shorter than the snoop response timeout.
    """
    others = (0, 2, 3)
    waiting = plan.waiting if held else ()
    marks, requests, stopped = [], [], []
    for number, sent in enumerate([plan.first] + plan.later):
        if number == 2 and held:
            stopped += await refill(env)
            if stopped:
                break
        reseed(env, f"burst {number}")
        marks.append(burst(env, sent, number=100 * number))
        requests.append(sent)
        if not await settled_within(env, others, ROUND_LIMIT, waiting):
            stopped.append(f"burst {number + 1}: agents {list(others)} not answered within {ROUND_LIMIT} cycles")
            break
    delays, missing, grants = [], [], []
    for mark, sent in zip(marks, requests):
        found, lost = snoop_delays(env, sent, mark, skip=(SNP_HELD,))
        delays.append(found)
        missing += lost
        grants += grant_delays(env, [r for r in sent if SNP_HELD not in r[2]], mark)
    return {"snoop": delays, "grant": grants, "missing": missing, "stopped": stopped}


def compare_snoops(log, label, base, held, slack):
    broken = list(held["stopped"])
    if base["stopped"] or base["missing"]:
        broken.append(f"the well-behaved run itself stopped: {base['stopped'] + base['missing']}")
    if held["missing"]:
        broken.append(f"{len(held['missing'])} snoops of agents 2 and 3 never sent, first ones: {held['missing'][:4]}")
    for number, (before, after) in enumerate(zip(base["snoop"], held["snoop"])):
        log.info("%s burst %d snoops of agents 2 and 3: well-behaved %s | held %s", label, number + 1,
                 spread(before), spread(after))
        _, _, base_max = figures(before)
        _, _, most = figures(after)
        if most is not None and base_max is not None and most > base_max + SNOOP_SLACK * slack:
            broken.append(f"burst {number + 1}: a snoop of agent 2 or 3 left {most} cycles after its request, "
                          f"{base_max} well-behaved (slack {SNOOP_SLACK * slack})")
    unanswered = sum(value is None for value in held["grant"])
    base_grants = [value for value in base["grant"] if value is not None]
    held_grants = [value for value in held["grant"] if value is not None]
    log.info("%s grants of requests snooping only agents 2 and 3: well-behaved %s | held %s, %d unanswered", label,
             spread(base_grants), spread(held_grants), unanswered)
    _, _, base_max = figures(base_grants)
    _, _, most = figures(held_grants)
    if unanswered:
        broken.append(f"{unanswered} get-ownerships snooping only agents 2 and 3 got no grant")
    if most is not None and base_max is not None and most > base_max + GRANT_SLACK * slack:
        broken.append(f"a get-ownership snooping only agents 2 and 3 was granted after {most} cycles, "
                      f"{base_max} well-behaved (slack {GRANT_SLACK * slack})")
    return broken


async def snp_depth(dut, seed, options, slack):
    """Agent 1 holds its SNP credits with twelve snoops due to it while agents 2 and 3 are snooped."""
    env = await bring_up(dut, seed, options)
    await env.set_reg("TICK_DIV", TICK_DIV)
    await env.set_reg("SNP_TIMEOUT", SNP_TIMEOUT)
    await env.cycles(300)
    pool = LinePool(0x500_0000)
    label = f"SNP held by agent {SNP_HELD}:"

    plan = SnoopPlan(pool)
    await share(env, plan.shared)
    base = await snoop_round(env, plan, held=False)
    await settle(env, (0, 1, 2, 3), SHARE_LIMIT)

    # The held agent spends the home's SNP credits on snoops that it still answers.
    plan = SnoopPlan(pool)
    spend = pool.take(env.ports[SNP_HELD].grants["snp"])
    await share(env, {SNP_HELD: plan.shared[SNP_HELD] + spend})
    await share(env, {a: lines for a, lines in plan.shared.items() if a != SNP_HELD})
    await env.wait_for(lambda: not env.ports[SNP_HELD].owed["snp"], 200, f"agent {SNP_HELD}'s SNP credits returned")
    hold(env.core, SNP_HELD, "snp")
    cpu2 = env.cpu(2)
    spent = 0
    while home_holds(env.core, SNP_HELD, "snp"):
        line = spend.pop(0)
        count = len(cpu2.completed)
        assert cpu2.request(OP_GET_OWN, line, new_data=bytes(64)), f"agent 2 could not ask for {line:#x}"
        await completed(env, cpu2, OP_GET_OWN, line, count)
        spent += 1
    dut._log.info("agent %d answered %d snoops after it stopped returning SNP credits", SNP_HELD, spent)
    await env.clear_faults()
    lost = [port.counts["lost"] for port in env.ports]
    ups = len(env.core.ups[SNP_HELD])

    since = env.cycle
    mark = len(env.core.flit_log)
    held = await snoop_round(env, plan, held=True)
    measured_to = env.cycle
    to_held = env.core.flits("snp", agent=SNP_HELD, since=since)
    dut._log.info("%s %d snoops due to it in the first burst, %d reached it, %d credits given back", label,
                  len(plan.waiting), len(to_held), 0 if held["stopped"] else SNP_GIFT)
    broken = compare_snoops(dut._log, label, base, held, slack)
    if len(to_held) > SNP_GIFT:
        broken.append(f"{len(to_held)} snoops reached agent {SNP_HELD}, which gave back {SNP_GIFT} credits")
    assert not held["stopped"], "held agent stopped the others:\n" + "\n".join(broken)

    # Snoop response timeout of the held agent
    due = [r["sent"] for a in (0, 2, 3) for r in _records(env, a, mark) if r["line"] in plan.waiting]
    earliest = min(due) + (SNP_TIMEOUT - 1) * TICK_DIV
    latest = max(due) + DECIDE_LIMIT + (SNP_TIMEOUT + 1) * TICK_DIV + FAULT_LIMIT
    seen = await env.wait_fault(HFC["SNP_TIMEOUT"], since, limit=max(latest - env.cycle, 1))
    dut._log.info("snoops due from %d to %d, measurement over at %d, timeout reported at %d", min(due), max(due),
                  measured_to, seen)
    assert seen >= earliest, f"snoop timeout at {seen}, before {SNP_TIMEOUT - 1} ticks from {min(due)}"
    if measured_to > seen:
        broken.append(f"the held measurement ran until {measured_to}, past the timeout at {seen}")
    await env.wait_for(lambda: len(env.core.downs[SNP_HELD]) > lost[SNP_HELD], 40, "the held agent's link taken down")
    down = env.core.downs[SNP_HELD][lost[SNP_HELD]][0]
    codes = env.faults.codes(since)
    assert set(codes) == {HFC["SNP_TIMEOUT"]}, f"fault codes {codes} while agent {SNP_HELD} held its SNP credits"
    give_back(env.core, SNP_HELD, "snp")
    await settle(env, (0, 2, 3), FINISH_LIMIT)
    ends = [r["done"] for a in (0, 2, 3) for r in _records(env, a, mark) if r["line"] in plan.waiting]
    assert None not in ends, f"a request that waited on agent {SNP_HELD} got no grant"
    late = [end - down for end in ends if end >= down]
    dut._log.info("of the requests that waited on agent %d, %d ended on its answers to the returned credits and %d "
                  "were granted %s to %s cycles after its link went down", SNP_HELD, len(ends) - len(late), len(late),
                  min(late, default=None), max(late, default=None))
    others_lost = [port.counts["lost"] - before for port, before in zip(env.ports, lost)]
    expected = [int(a == SNP_HELD) for a in range(len(env.ports))]
    assert others_lost == expected, f"links lost per agent {others_lost}, only agent {SNP_HELD}'s should go down"

    # The held agent comes back and is served.
    await env.wait_for(lambda: len(env.core.ups[SNP_HELD]) > ups and env.ports[SNP_HELD].up, LINK_LIMIT,
                       f"agent {SNP_HELD} back up")
    dut._log.info("agent %d back up %d cycles after its link went down", SNP_HELD,
                  env.core.ups[SNP_HELD][-1] - down)
    line = pool.take()[0]
    cpu = env.cpu(SNP_HELD)
    count = len(cpu.completed)
    assert cpu.request(OP_RD_SHARED, line)
    await completed(env, cpu, OP_RD_SHARED, line, count)
    await env.clear_faults()
    await env.finish()
    assert not broken, "held agent slowed the others:\n" + "\n".join(broken)


def _records(env, agent, mark):
    return [r for r in answers(env.core, agent, start=mark) if r["kind"] == "grant"]


# DAT OUT HELD WITH A LINE HALF SENT
async def read_round(env, pool, readers, among, gift=None, waiting=()):
    reseed(env, "reads")
    mark, start = await read_stream(env, readers, pool, READS_PER_ROUND, READ_GAP, among, gift)
    done = await settled_within(env, readers, ROUND_LIMIT, waiting)
    latency, open_count, rate = read_figures(env, readers, mark, start)
    return {"read": latency, "open": open_count, "rate": rate, "done": done, "start": start}


def compare_reads(log, label, base, held, slack):
    broken = []
    if not base["done"] or base["open"]:
        broken.append(f"the well-behaved run itself left {base['open']} reads unanswered")
    if not held["done"] or held["open"]:
        broken.append(f"{held['open']} reads of the other agents unanswered {ROUND_LIMIT} cycles after their round "
                      f"at cycle {held['start']}")
    for a in sorted(held["read"]):
        _, base_mean, base_max = figures(base["read"][a])
        count, mean, most = figures(held["read"][a])
        log.info("%s reads of agent %d: well-behaved %s | held %s", label, a, spread(base["read"][a]),
                 spread(held["read"][a]))
        if not count or base_max is None:
            continue
        if most > base_max + 2 * READ_SLACK * slack or mean > base_mean + READ_SLACK * slack:
            broken.append(f"agent {a}: read latency mean {mean} max {most} cycles while held, {base_mean} and "
                          f"{base_max} well-behaved (slack {READ_SLACK * slack}, twice that on the max)")
    log.info("%s read data %.3f beats per cycle well-behaved, %.3f held", label, base["rate"], held["rate"])
    if held["rate"] < RATE_FLOOR * base["rate"]:
        broken.append(f"read data at {held['rate']:.3f} beats per cycle while held, {base['rate']:.3f} well-behaved")
    return broken


def half_sent(beats):
    """Lines of which exactly one beat was seen."""
    count = {}
    for _, _, (txn, _, _) in beats:
        count[txn] = count.get(txn, 0) + 1
    return sum(seen == 1 for seen in count.values())


def held_reads(pool):
    return [(DATO_HELD, OP_RD_SHARED if number % 2 else OP_RD_ONCE, line)
            for number, line in enumerate(pool.take(HELD_READS))]


async def dato_depth(dut, seed, options, slack):
    """Agent 3 stops its DAT out credits at an odd count while its reads and the others' share the beats."""
    env = await bring_up(dut, seed, options)
    readers = (0, 1, 2)
    cpu = env.cpu(DATO_HELD)
    pool = LinePool(0x600_0000)
    label = f"DAT out held by agent {DATO_HELD}:"
    base = await read_round(env, pool, readers, held_reads(pool))
    await settle(env, (0, 1, 2, 3), SHARE_LIMIT)

    # The home spends its DAT out credits of the held agent on whole lines, and then gets an odd count.
    await env.wait_for(lambda: not env.ports[DATO_HELD].owed["dato"], 200, f"agent {DATO_HELD}'s credits returned")
    hold(env.core, DATO_HELD, "dato")
    spent = 0
    while home_holds(env.core, DATO_HELD, "dato"):
        line = pool.take()[0]
        count = len(cpu.completed)
        assert cpu.request(OP_RD_ONCE, line)
        await completed(env, cpu, OP_RD_ONCE, line, count)
        spent += 1
    since = env.cycle
    dut._log.info("agent %d took %d reads after it stopped returning DAT out credits", DATO_HELD, spent)

    broken = []
    given = 0
    for round_number, gift in enumerate(DATO_GIFTS):
        if round_number == 0:
            give(env.core, DATO_HELD, "dato", gift)
            await env.wait_for(lambda: not gifts_left(env.core, DATO_HELD, "dato"), 40, "credits let through")
            found = await read_round(env, pool, readers, held_reads(pool))
        else:
            found = await read_round(env, pool, readers, held_reads(pool),
                                     gift=(READS_PER_ROUND // 3, DATO_HELD, "dato", gift))
        given += gift
        beats = env.core.flits("dato", agent=DATO_HELD, since=since)
        halves = half_sent(beats)
        dut._log.info("%s round %d after %d credits let through: %d beats reached it, %d read lines of it open, %d "
                      "of them half sent", label, round_number + 1, given, len(beats), len(cpu.outstanding), halves)
        if len(beats) > given:
            broken.append(f"{len(beats)} beats reached agent {DATO_HELD}, which gave back {given} credits")
        assert halves or not found["done"], \
            f"round {round_number + 1} left no line of agent {DATO_HELD} half sent, so it did not test the odd stop"
        missed = compare_reads(dut._log, f"{label} round {round_number + 1}:", base, found, slack)
        broken += missed
        if not found["done"]:
            break

    give_back(env.core, DATO_HELD, "dato")
    await settle(env, (0, 1, 2, 3), SHARE_LIMIT)
    await env.finish()
    assert not broken, "held agent slowed the others:\n" + "\n".join(broken)


# TESTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_depth_held_by_one_agent(dut):
    """Twelve snoops wait on agent 1, which holds its SNP credits; snoops of agents 2 and 3 leave on time."""
    await snp_depth(dut, 311, CALM, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dato_depth_held_by_one_agent(dut):
    """Agent 3's DAT out credits stop in the middle of a line; the others' read data keeps flowing."""
    await dato_depth(dut, 313, CALM, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_depth_with_backpressure(dut):
    """The SNP case with memory backpressure and random credit return on the other agents."""
    await snp_depth(dut, 314, STALLED, STALLED_SLACK)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dato_depth_with_backpressure(dut):
    """The DAT out case with memory backpressure and random credit return on the other agents."""
    await dato_depth(dut, 316, STALLED, STALLED_SLACK)
