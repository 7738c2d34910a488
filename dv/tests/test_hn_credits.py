import cocotb

from dv.env.hn_credits import (
    LinePool,
    answers,
    figures,
    first_snoop,
    give_back,
    hold,
    home_holds,
    latencies,
    line_data,
    show,
)
from dv.env.hn_ext import FAULT_LIMIT, HFC, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import GRANT_LIMIT, completed, quiet_cpus
from dv.model.hn_flit import FULL_MASK, OP_GET_OWN, OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE

LIMIT_US = 600

# TIMEOUT SET-UP
TICK_DIV = 64
SNP_TIMEOUT = 48  # ticks, so a snoop held back times out 3,008 to 3,136 cycles after it is due
TIMEOUT_CYCLES = SNP_TIMEOUT * TICK_DIV

# BOUNDS
SNOOP_SLACK = 4  # cycles a snoop to a well-behaved agent may lose against the same probe with nobody holding
READ_SLACK = 8  # cycles a read's mean latency may lose, and twice this its worst one
ACK_SLACK = 8  # the same for write-acks
RATE_FLOOR = 0.9  # share of the well-behaved run's answers per cycle that must still be reached
RANDOM_MEAN = 1.1  # random traffic's mean latency against the well-behaved run, plus the read slack
RANDOM_MAX = 1.25  # and its worst latency, whose sample varies most
FINISH_LIMIT = 200  # cycles from the held agent's link-down to the end of the requests that waited on it
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's requests
SETTLE_LIMIT = 4000
WRITE_WAIT = 1000  # cycles the bridge's write is given while agent 2 still holds its RSP credits
WRITE_ENTRIES = 32

CALM = {"credit_stall": 0.0, "send_stall": 0.0, "mem_ready_stall": 0.0, "mem_valid_stall": 0.0, "interleave": 0.0}
STALLED = {"credit_stall": 0.3, "send_stall": 0.1, "mem_ready_stall": 0.3, "mem_valid_stall": 0.3, "interleave": 0.2}
STALLED_SLACK = 2  # slack factor with random memory and credit stalls, whose sample varies more

# SET-UP SHARED BY THE TESTS
TRK_SHARE = 8  # trackers per agent, so that no agent's waiting requests can take the others' trackers
WR_CAP_BASE = 0x140
WR_SHARE = 8  # write entries per agent, so that no agent's unanswered write-lines take the others' entries
SERVED_PAGES = (0x0000, 0x7FFF)
REFUSED_BASE = 0x900_0000  # outside the served pages

BRIDGE = 0
RANDOM_DOMAINS = 4  # domains of the bridge's random writes
WAITING_DOMAIN = 5  # a write that waits on the held agent must not head a domain that random writes use


# REQUESTS OF ONE AGENT
def ask(env, agent, op, line, number=0, domain=None):
    """A get-ownership or read of agent; the bridge's get-ownership is a full-line write."""
    if agent == BRIDGE:
        if op == OP_GET_OWN:
            domain = number % RANDOM_DOMAINS if domain is None else domain
            env.bridge.write(line, line_data(number), FULL_MASK, domain=domain, ordered=False)
        else:
            assert env.bridge.read_once(line) is not None, "the bridge has no txn left"
        return
    cpu = env.cpu(agent)
    new_data = line_data(number) if op == OP_GET_OWN else None
    assert cpu.request(op, line, new_data=new_data), f"agent {agent} could not send {op} of {line:#x}"


def quiet(env, a, waiting):
    """The agent has nothing open but its requests of the waiting lines."""
    agent = env.agents[a]
    if a == BRIDGE:
        work = [t for t in agent.trackers if t["line"] not in waiting] or agent.acks or agent.reads
    else:
        work = [line for line in agent.outstanding if line not in waiting] or agent.wr_pending or agent.deferred
    return not work and agent.port.idle()


async def settle(env, agents, limit=SETTLE_LIMIT, waiting=()):
    try:
        await env.wait_for(lambda: all(quiet(env, a, waiting) for a in agents), limit,
                           f"agents {list(agents)} answered and idle")
    except AssertionError as error:
        raise AssertionError(f"{error}; still open: {open_work(env, agents)}") from None


def open_work(env, agents):
    found = {}
    for a in agents:
        agent, port = env.agents[a], env.ports[a]
        if a == BRIDGE:
            work = {"trackers": [(t["line"], t["state"]) for t in agent.trackers], "acks": len(agent.acks),
                    "reads": len(agent.reads)}
        else:
            work = {"outstanding": [(hex(line), r["op"]) for line, r in agent.outstanding.items()],
                    "write-acks": len(agent.wr_pending), "deferred": len(agent.deferred)}
        work["queued"] = [len(q) for q in (port.acq_q, port.rel_q, port.dati_q, port.srsp_q)]
        found[a] = work
    return found


async def bring_up(dut, seed, options):
    env = ExtEnv(dut, seed=seed, **options)
    await env.start()
    quiet_cpus(env)
    for a in range(len(env.ports)):
        await env.write(TRK_CAP_BASE + 4 * a, TRK_SHARE)
    await env.set_range(*SERVED_PAGES)
    return env


def cpus_of(agents):
    return [a for a in agents if a != BRIDGE]


# PROBES
async def grant_probes(env, agents, pool, rounds=2, waiting=()):
    """Get-ownership of lines nobody holds, one at a time, each followed by the write-line of the line."""
    grants, acks = {a: [] for a in agents}, {a: [] for a in agents}
    for number in range(rounds):
        for a in agents:
            mark = len(env.core.flit_log)
            line = pool.take()[0]
            ask(env, a, OP_GET_OWN, line, number)
            await settle(env, [a], waiting=waiting)
            if a != BRIDGE:
                env.cpu(a).write_back(line)
                await settle(env, [a], waiting=waiting)
            records = answers(env.core, a, start=mark)
            grants[a] += latencies(records, "grant")
            acks[a] += latencies(records, "ack")
            await env.cycles(4)
    return grants, acks


async def snoop_probes(env, agents, pool, waiting=()):
    """Each CPU shares a fresh line and each other agent asks for ownership of it.

    Returns per sharer the cycles from the get-ownership on the REQ pins to the snoop on the SNP pins.
    """
    found = {a: [] for a in cpus_of(agents)}
    number = 0
    for sharer in cpus_of(agents):
        for asker in agents:
            if asker == sharer:
                continue
            line = pool.take()[0]
            ask(env, sharer, OP_RD_SHARED, line)
            await settle(env, [sharer], waiting=waiting)
            mark = len(env.core.flit_log)
            since = env.cycle
            ask(env, asker, OP_GET_OWN, line, number)
            await settle(env, [asker, sharer], waiting=waiting)
            sent = min(r["sent"] for r in answers(env.core, asker, start=mark) if r["kind"] == "grant")
            snoop = first_snoop(env.core, sharer, line, since)
            assert snoop is not None, f"agent {sharer} was not snooped for {line:#x} that it shared"
            found[sharer].append(snoop - sent)
            number += 1
    return found


async def read_probes(env, agents, pool, count=36, gap=4, waiting=(), among=()):
    """Reads of fresh lines, one every gap cycles round the agents; returns latencies and beats per cycle.

    among holds (agent, op, line) reads of the held agent, sent one after every third probe, so that
    its data reaches the home between the others' data.
    """
    mark = len(env.core.flit_log)
    among = list(among)
    for number in range(count):
        ask(env, agents[number % len(agents)], OP_RD_ONCE, pool.take()[0])
        if among and number % 3 == 2:
            ask(env, *among.pop(0))
        await env.cycles(gap)
    await settle(env, agents, waiting=waiting)
    reads, sent, done = {}, [], []
    for a in agents:
        records = [r for r in answers(env.core, a, start=mark) if r["kind"] == "read"]
        reads[a] = latencies(records)
        sent += [r["sent"] for r in records]
        done += [r["done"] for r in records]
    return reads, 2 * len(done) / (max(done) - min(sent) + 1)


async def random_window(env, agents, hot, cycles=500, cpu_rate=0.2, bridge_rate=0.15, waiting=()):
    """Random traffic of the agents on fresh hot lines for cycles; returns answers in the window per 100
    cycles and the latency of every request sent in it.

    Each agent and its port draw from the same seed in every window, so that the well-behaved and the
    held runs offer the same requests and differ only by what the home does.
    """
    mark = len(env.core.flit_log)
    start = env.cycle
    for a in agents:
        agent = env.agents[a]
        agent.rng.seed(f"window{a}:{env.core.seed}")
        agent.port.rng.seed(f"window port{a}:{env.core.seed}")
        agent.lines = list(hot)
        agent.rate = bridge_rate if a == BRIDGE else cpu_rate
    await env.cycles(cycles)
    for a in agents:
        env.agents[a].rate = 0.0
    end = env.cycle
    await settle(env, agents, waiting=waiting)
    records = [r for a in agents for r in answers(env.core, a, since=start, until=end, start=mark)]
    inside = [r for r in records if r["done"] is not None and r["done"] < end]
    return 100 * len(inside) / cycles, latencies(records)


async def measure(env, agents, pool, waiting=(), among=()):
    found = {"start": env.cycle}
    found["grant"], found["ack"] = await grant_probes(env, agents, pool, waiting=waiting)
    found["stages"] = [env.cycle]
    found["snoop"] = await snoop_probes(env, agents, pool, waiting=waiting)
    found["stages"].append(env.cycle)
    found["read"], found["read_rate"] = await read_probes(env, agents, pool, waiting=waiting, among=among)
    found["stages"].append(env.cycle)
    found["random_rate"], found["random"] = await random_window(env, agents, pool.take(8), waiting=waiting)
    found["end"] = env.cycle
    return found


# COMPARISON WITH THE WELL-BEHAVED RUN
def compare(log, base, held, label, random_extra, slack=1):
    """Logs both runs side by side and returns every bound the held run breaks."""
    broken = []
    log.info("%s well-behaved run from cycle %d to %d, held run from %d to %d (probes of snoops, reads and random "
             "traffic from %s and %s)", label, base["start"], base["end"], held["start"], held["end"], base["stages"],
             held["stages"])
    for kind in ("grant", "ack", "snoop", "read"):
        for a in sorted(held[kind]):
            log.info("%s %s agent %d: well-behaved %s | held %s", label, kind, a, show(base[kind][a]),
                     show(held[kind][a]))
    for a, values in held["grant"].items():
        if values and max(values) > GRANT_LIMIT:
            broken.append(f"agent {a}: get-ownership needing no snoop granted after {max(values)} cycles, "
                          f"the limit is {GRANT_LIMIT}")
    for kind, limit in (("snoop", SNOOP_SLACK * slack), ("ack", ACK_SLACK * slack), ("read", READ_SLACK * slack)):
        for a, values in held[kind].items():
            _, base_mean, base_max = figures(base[kind][a])
            count, mean, most = figures(values)
            if base_max is None and not count:
                continue
            if base_max is None or not count:
                broken.append(f"agent {a}: no {kind} figure (well-behaved {base_max}, held {count} answered)")
                continue
            worst = limit if kind == "snoop" else 2 * limit
            if most > base_max + worst or (kind != "snoop" and mean > base_mean + limit):
                broken.append(f"agent {a}: {kind} latency mean {mean} max {most} cycles while held, "
                              f"{base_mean} and {base_max} well-behaved (slack {limit}, {worst} on the max)")
    log.info("%s read data %.3f beats per cycle well-behaved, %.3f held", label, base["read_rate"],
             held["read_rate"])
    if held["read_rate"] < RATE_FLOOR * base["read_rate"]:
        broken.append(f"read data at {held['read_rate']:.3f} beats per cycle while held, "
                      f"{base['read_rate']:.3f} well-behaved")
    log.info("%s random traffic: well-behaved %.2f answers per 100 cycles, %s | held %.2f, %s", label,
             base["random_rate"], show(base["random"]), held["random_rate"], show(held["random"]))
    if held["random_rate"] < RATE_FLOOR * base["random_rate"]:
        broken.append(f"random traffic answered at {held['random_rate']:.2f} per 100 cycles while held, "
                      f"{base['random_rate']:.2f} well-behaved")
    _, base_mean, base_max = figures(base["random"])
    _, mean, most = figures(held["random"])
    if None in (base_mean, mean):
        broken.append("no random traffic answered")
    elif mean > RANDOM_MEAN * base_mean + READ_SLACK * slack or most > RANDOM_MAX * base_max + random_extra:
        broken.append(f"random traffic latency mean {mean} max {most} cycles while held, {base_mean} and {base_max} "
                      f"well-behaved ({random_extra} more allowed on the max)")
    return broken


def lost_counts(env):
    return [port.counts["lost"] for port in env.ports]


# SNP HELD
async def snp_held(dut, seed, options, slack):
    """Agent 1 shares lines and returns no SNP credit; agents 0, 2 and 3 snoop one another."""
    env = await bring_up(dut, seed, options)
    await env.set_reg("TICK_DIV", TICK_DIV)
    await env.set_reg("SNP_TIMEOUT", SNP_TIMEOUT)
    await env.cycles(300)
    others = (0, 2, 3)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    pool = LinePool(0x200_0000)
    base = await measure(env, others, pool)

    # Agent 1 takes lines shared, one of them together with agent 2.
    held_lines = pool.take(12)
    both = pool.take()[0]
    for line in held_lines + [both]:
        ask(env, 1, OP_RD_SHARED, line)
    ask(env, 2, OP_RD_SHARED, both)
    await settle(env, (1, 2))
    await env.wait_for(lambda: not env.ports[1].owed["snp"], 200, "agent 1's SNP credits returned")
    hold(env.core, 1, "snp")

    # Agent 2 spends the home's SNP credits for agent 1 on snoops that agent 1 still answers.
    spent = 0
    while home_holds(env.core, 1, "snp"):
        line = held_lines.pop(0)
        count = len(cpu2.completed)
        ask(env, 2, OP_GET_OWN, line, spent)
        await completed(env, cpu2, OP_GET_OWN, line, count)
        spent += 1
    dut._log.info("agent 1 answered %d snoops after it stopped returning SNP credits", spent)
    await env.clear_faults()
    lost = lost_counts(env)
    ups = len(env.core.ups[1])

    # Requests that wait on agent 1's snoops, and one of them snooping agent 2 too
    since = env.cycle
    waiting = [(3, OP_GET_OWN, held_lines[0]), (2, OP_RD_UNIQUE, held_lines[1]), (0, OP_GET_OWN, held_lines[2]),
               (3, OP_GET_OWN, both)]
    marks = {a: len(env.core.flit_log) for a, _, _ in waiting}
    for number, (a, op, line) in enumerate(waiting):
        ask(env, a, op, line, number, domain=WAITING_DOMAIN)
    await env.cycles(40)
    due = min(r["sent"] for a, _, _ in waiting for r in answers(env.core, a, start=marks[a]))
    both_sent = next(r["sent"] for r in answers(env.core, 3, start=marks[3]) if r["line"] == both)
    base_snoop = max(v for values in base["snoop"].values() for v in values)
    bound = base_snoop + SNOOP_SLACK * slack
    for _ in range(bound):
        if first_snoop(env.core, 2, both, since) is not None:
            break
        await env.step()
    assert not env.core.flits("snp", agent=1, since=since), "a snoop reached agent 1 with no SNP credit at the home"

    held = await measure(env, others, pool, waiting={line for _, _, line in waiting})
    measured_to = env.cycle
    broken = compare(dut._log, base, held, "SNP held by agent 1:", TIMEOUT_CYCLES, slack)
    snooped = first_snoop(env.core, 2, both, since)
    both_snoop = None if snooped is None else snooped - both_sent
    dut._log.info("snoop to agent 2 of a line shared with agent 1: %s cycles after the request (well-behaved worst "
                  "%d)", both_snoop, base_snoop)
    if both_snoop is None or both_snoop > bound:
        broken.append(f"snoop to agent 2 of a line agent 1 shares left {both_snoop} cycles after the request, "
                      f"the bound is {bound}")

    # Snoop response timeout on agent 1
    earliest, latest = due + (SNP_TIMEOUT - 1) * TICK_DIV, due + GRANT_LIMIT + (SNP_TIMEOUT + 1) * TICK_DIV
    seen = await env.wait_fault(HFC["SNP_TIMEOUT"], since, limit=max(latest + FAULT_LIMIT - env.cycle, 1))
    dut._log.info("requests due at %d, measurement over at %d, timeout reported at %d (%d cycles after due)", due,
                  measured_to, seen, seen - due)
    assert seen >= earliest, f"snoop timeout at {seen}, before {SNP_TIMEOUT - 1} ticks from {due}"
    if measured_to > seen:
        broken.append(f"the held measurement ran until {measured_to}, past the timeout at {seen}")
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | 1 << 8 | HFC["SNP_TIMEOUT"], \
        f"FAULT_FIRST {first:#x}, expected code {HFC['SNP_TIMEOUT']} of agent 1"
    await env.wait_for(lambda: len(env.core.downs[1]) > lost[1], 40, "agent 1's link taken down")
    down = env.core.downs[1][lost[1]][0]
    status = await env.reg("LINK_STATUS")
    dut._log.info("agent 1 down at %d, LINK_STATUS %#x at %d", down, status, env.cycle)
    if len(env.core.ups[1]) > ups:
        broken.append(f"LINK_STATUS not read while agent 1 was down (down at {down}, up again at "
                      f"{env.core.ups[1][-1]}), because the held measurement ran past the timeout")
    elif status & 0x000F_000F != 0x0002_000D:
        broken.append(f"LINK_STATUS read {status:#x} with only agent 1's link down, not 0x2000d")
    codes = env.faults.codes(since)
    assert set(codes) == {HFC["SNP_TIMEOUT"]}, f"fault codes {codes} while agent 1 held its SNP credits"
    snoops = env.core.flits("snp", agent=1, since=since)
    assert not snoops, f"snoops reached agent 1 at {[c for c, _, _ in snoops]} with no SNP credit at the home"
    give_back(env.core, 1, "snp")
    await settle(env, others, limit=FINISH_LIMIT)
    ends = [r["done"] for a, _, _ in waiting for r in answers(env.core, a, start=marks[a])
            if r["line"] in [line for _, _, line in waiting] and r["kind"] != "ack"]
    assert None not in ends, "a request that waited on agent 1 got no answer"
    assert min(ends) >= down, f"a request answered at {min(ends)} before agent 1's snoop ended at {down}"
    dut._log.info("requests that waited on agent 1 answered %d to %d cycles after its link went down",
                  min(ends) - down, max(ends) - down)
    others_lost = [count - before for count, before in zip(lost_counts(env), lost)]
    assert others_lost == [0, 1, 0, 0], f"links lost per agent {others_lost}, only agent 1's should go down"

    # Agent 1 comes back and is served.
    await env.wait_for(lambda: len(env.core.ups[1]) > ups and env.ports[1].up, LINK_LIMIT, "agent 1 back up")
    dut._log.info("agent 1 back up %d cycles after its link went down", env.core.ups[1][-1] - down)
    line = pool.take()[0]
    count = len(cpu1.completed)
    ask(env, 1, OP_RD_SHARED, line)
    await completed(env, cpu1, OP_RD_SHARED, line, count)
    await env.clear_faults()
    await env.finish()
    assert not broken, "held agent slowed the others:\n" + "\n".join(broken)


# RSP HELD
async def rsp_held(dut, seed, options, slack):
    """Agent 2 takes no RSP flit with grants and write-acks outstanding; agents 0, 1 and 3 go on."""
    env = await bring_up(dut, seed, options)
    others = (0, 1, 3)
    cpu2 = env.cpu(2)
    pool = LinePool(0x300_0000)
    base = await measure(env, others, pool)

    owned = pool.take(6)
    for line in owned:
        ask(env, 2, OP_RD_UNIQUE, line)
    await settle(env, [2])
    await env.wait_for(lambda: not env.ports[2].owed["rsp"], 200, "agent 2's RSP credits returned")
    hold(env.core, 2, "rsp")
    spent = 0
    while home_holds(env.core, 2, "rsp"):
        line = pool.take()[0]
        count = len(cpu2.completed)
        ask(env, 2, OP_GET_OWN, line, spent)
        await completed(env, cpu2, OP_GET_OWN, line, count)
        spent += 1
    since = env.cycle
    waiting = pool.take(4)
    for number, line in enumerate(waiting):
        ask(env, 2, OP_GET_OWN, line, number)
    for line in owned:
        cpu2.write_back(line)
    refused = LinePool(REFUSED_BASE).take(2)
    for line in refused:
        env.send_refused(2, OP_GET_OWN, line)
    await env.cycles(60)
    assert not env.core.flits("rsp", agent=2, since=since), "an RSP flit reached agent 2 with no credit at the home"
    dut._log.info("agent 2 took %d grants after it stopped returning RSP credits, %d get-ownerships, %d refused "
                  "ones and %d write-lines now wait", spent, len(waiting), len(refused), len(owned))

    held = await measure(env, others, pool)
    broken = compare(dut._log, base, held, "RSP held by agent 2:", 0, slack)
    give_back(env.core, 2, "rsp")
    await settle(env, [2])
    await env.finish()
    assert not broken, "held agent slowed the others:\n" + "\n".join(broken)


async def rsp_held_many_write_backs(dut, seed, options):
    """Agent 2 writes back more lines than there are write entries while it takes no RSP flit."""
    env = await bring_up(dut, seed, options)
    for a in range(len(env.ports)):
        await env.write(WR_CAP_BASE + 4 * a, WR_SHARE)
    cpu2 = env.cpu(2)
    pool = LinePool(0x340_0000)
    _, base = await grant_probes(env, (BRIDGE,), pool)
    owned = pool.take(WRITE_ENTRIES + env.ports[2].grants["rsp"] + 8)
    for first in range(0, len(owned), TRK_SHARE):
        for line in owned[first:first + TRK_SHARE]:
            ask(env, 2, OP_RD_UNIQUE, line)
        await settle(env, [2])
    await env.wait_for(lambda: not env.ports[2].owed["rsp"], 200, "agent 2's RSP credits returned")
    hold(env.core, 2, "rsp")
    for line in owned:
        cpu2.write_back(line)
    await env.wait_for(lambda: not home_holds(env.core, 2, "rsp"), 2000, "the home's RSP credits of agent 2 spent")
    await env.cycles(200)
    waiting = len(cpu2.wr_pending)

    # One write of the bridge, given far longer than it takes with agent 2 well-behaved
    mark = len(env.core.flit_log)
    ask(env, BRIDGE, OP_GET_OWN, pool.take()[0])
    for _ in range(WRITE_WAIT):
        if env.bridge.idle():
            break
        await env.step()
    released = env.cycle
    give_back(env.core, 2, "rsp")
    await settle(env, [BRIDGE, 2])
    records = answers(env.core, BRIDGE, start=mark)
    grant, ack = latencies(records, "grant"), latencies(records, "ack")
    sent = min(r["sent"] for r in records if r["kind"] == "ack") if ack else None
    dut._log.info("agent 2 has %d write-acks waiting; the bridge's grant after %s cycles, its write-line sent at %s "
                  "and acknowledged after %s cycles (well-behaved %s), agent 2's credits back at %d", waiting, grant,
                  sent, ack, show(base[BRIDGE]), released)
    await env.finish()
    assert waiting > WRITE_ENTRIES, f"only {waiting} write-acks of agent 2 waited, not more than the write entries"
    assert ack and sent + ack[0] < released, \
        f"the bridge's write-ack waited for agent 2's RSP credits: {ack} cycles after its write-line, " \
        f"{show(base[BRIDGE])} well-behaved"


# DAT OUT HELD
async def dato_held(dut, seed, options, slack):
    """Agent 3 returns no DAT out credit with reads outstanding; agents 0, 1 and 2 keep reading."""
    env = await bring_up(dut, seed, options)
    others = (0, 1, 2)
    cpu3 = env.cpu(3)
    pool = LinePool(0x400_0000)
    base = await measure(env, others, pool)

    await env.wait_for(lambda: not env.ports[3].owed["dato"], 200, "agent 3's DAT out credits returned")
    hold(env.core, 3, "dato")
    spent = 0
    while home_holds(env.core, 3, "dato"):
        line = pool.take()[0]
        count = len(cpu3.completed)
        ask(env, 3, OP_RD_ONCE, line)
        await completed(env, cpu3, OP_RD_ONCE, line, count)
        spent += 1
    since = env.cycle
    waiting = pool.take(2)
    for number, line in enumerate(waiting):
        ask(env, 3, OP_RD_SHARED if number % 2 else OP_RD_ONCE, line)
    refused = LinePool(REFUSED_BASE).take(2)
    for number, line in enumerate(refused):
        env.send_refused(3, OP_RD_SHARED if number % 2 else OP_RD_ONCE, line)
    await env.cycles(120)
    assert not env.core.flits("dato", agent=3, since=since), "a beat reached agent 3 with no DAT out credit"
    among = [(3, OP_RD_SHARED if number % 2 else OP_RD_ONCE, line) for number, line in enumerate(pool.take(4))]
    dut._log.info("agent 3 took %d reads after it stopped returning DAT out credits, %d reads and %d refused ones "
                  "wait and %d more go out among the others' reads", spent, len(waiting), len(refused), len(among))

    held = await measure(env, others, pool, among=among)
    assert not env.core.flits("dato", agent=3, since=since), "a beat reached agent 3 with no DAT out credit"
    broken = compare(dut._log, base, held, "DAT out held by agent 3:", 0, slack)
    give_back(env.core, 3, "dato")
    await settle(env, [3])
    await env.finish()
    assert not broken, "held agent slowed the others:\n" + "\n".join(broken)


# TESTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_held_by_one_agent(dut):
    """Agent 1 holds its SNP credits: the others snoop one another on time, and its snoops time out."""
    await snp_held(dut, 301, CALM, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rsp_held_by_one_agent(dut):
    """Agent 2 holds its RSP credits: the others' grants and write-acks keep flowing."""
    await rsp_held(dut, 302, CALM, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dato_held_by_one_agent(dut):
    """Agent 3 holds its DAT out credits: the others' read data keeps flowing."""
    await dato_held(dut, 303, CALM, 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_held_with_backpressure(dut):
    """The SNP case with memory backpressure and random credit return on the other agents."""
    await snp_held(dut, 304, STALLED, STALLED_SLACK)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rsp_held_with_backpressure(dut):
    """The RSP case with memory backpressure and random credit return on the other agents."""
    await rsp_held(dut, 305, STALLED, STALLED_SLACK)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dato_held_with_backpressure(dut):
    """The DAT out case with memory backpressure and random credit return on the other agents."""
    await dato_held(dut, 306, STALLED, STALLED_SLACK)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rsp_held_past_the_write_entries(dut):
    """Agent 2 holds its RSP credits with more write-acks waiting than write entries; the bridge's go on."""
    await rsp_held_many_write_backs(dut, 307, CALM)
