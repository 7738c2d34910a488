from dv.env.hn_credits import answers, figures, first_snoop, line_data
from dv.model.hn_agents import CRD_MAX
from dv.model.hn_flit import FULL_MASK, OP_GET_OWN, OP_RD_ONCE

BRIDGE = 0


# CREDITS LET THROUGH A HOLD
def give(core, agent, pool, count):
    """The agent sends count of the pulses it keeps back, at most one per cycle, and holds the rest."""
    gifts = _gifts(core, agent)
    gifts[pool] = gifts.get(pool, 0) + count


def gifts_left(core, agent, pool):
    return _gifts(core, agent).get(pool, 0)


def _gifts(core, agent):
    if not hasattr(core, "credit_gifts"):
        core.credit_gifts = [None] * len(core.ports)
    if core.credit_gifts[agent] is None:
        core.credit_gifts[agent] = gifts = {}
        port = core.ports[agent]
        transmit = port.transmit

        # Wraps the hold's own wrapper, so a gift puts back a pulse that the hold kept.
        def gifted_transmit(now):
            drive = transmit(now)
            for pool, left in gifts.items():
                pin = f"{pool}_crd"
                if left and port.up and not drive[pin] and port.owed[pool] and port.home_held[pool] < CRD_MAX:
                    drive[pin] = 1
                    port.owed[pool] -= 1
                    port.home_held[pool] += 1
                    gifts[pool] = left - 1
            return drive

        port.transmit = gifted_transmit
    return core.credit_gifts[agent]


# SAME STALLS IN EVERY RUN
def reseed(env, key):
    """Restarts the random draws of the memory, the ports and the agents from key and the test's seed.

    A well-behaved and a held run that start from one key meet the same memory and credit stalls
    until the home's own answers set them apart.
    """
    seed = env.core.seed
    env.memory.rng.seed(f"{key} memory:{seed}")
    for a, (port, agent) in enumerate(zip(env.ports, env.agents)):
        port.rng.seed(f"{key} port{a}:{seed}")
        agent.rng.seed(f"{key} agent{a}:{seed}")


# REQUESTS
def ask(env, agent, op, line, number=0, domain=0):
    """A get-ownership or read of agent; the bridge's get-ownership is an unordered full-line write."""
    if agent == BRIDGE:
        if op == OP_GET_OWN:
            env.bridge.write(line, line_data(number), FULL_MASK, domain=domain, ordered=False)
        else:
            assert op == OP_RD_ONCE, "the bridge reads with read-once only"
            assert env.bridge.read_once(line) is not None, "the bridge has no txn left"
        return
    new_data = line_data(number) if op == OP_GET_OWN else None
    assert env.cpu(agent).request(op, line, new_data=new_data), f"agent {agent} could not send {op} of {line:#x}"


def quiet(env, a, waiting=()):
    """The agent has nothing open but its requests of the waiting lines."""
    agent = env.agents[a]
    if a == BRIDGE:
        work = [t for t in agent.trackers if t["line"] not in waiting] or agent.acks or agent.reads
    else:
        work = [line for line in agent.outstanding if line not in waiting] or agent.wr_pending or agent.deferred
    return not work and agent.port.idle()


async def settle(env, agents, limit, waiting=()):
    await env.wait_for(lambda: all(quiet(env, a, waiting) for a in agents), limit,
                       f"agents {list(agents)} answered and idle")


async def settled_within(env, agents, limit, waiting=(), until=None):
    """Waits up to limit cycles for the agents to go quiet and until() to hold; False if they did not."""
    for _ in range(limit):
        if all(quiet(env, a, waiting) for a in agents) and (until is None or until()):
            return True
        await env.step()
    return False


# SNOOP BURSTS
def burst(env, requests, number=0):
    """Sends every get-ownership of requests, a list of (asker, line, sharers), in list order per asker."""
    mark = len(env.core.flit_log)
    for offset, (asker, line, _) in enumerate(requests):
        ask(env, asker, OP_GET_OWN, line, number + offset, domain=offset % 4)
    return mark


def snoop_delays(env, requests, mark, skip=()):
    """Cycles from each get-ownership on the REQ pins to its snoop of each sharer not in skip.

    Returns (delays, missing), missing naming the snoops not seen.
    """
    sent = {}
    for asker in {asker for asker, _, _ in requests}:
        for record in answers(env.core, asker, start=mark):
            if record["kind"] == "grant":
                sent.setdefault((asker, record["line"]), record["sent"])
    delays, missing = [], []
    for asker, line, sharers in requests:
        start = sent.get((asker, line))
        for sharer in sharers:
            if sharer in skip:
                continue
            snooped = None if start is None else first_snoop(env.core, sharer, line, start)
            if snooped is None:
                missing.append(f"agent {sharer} for {line:#x} asked by agent {asker}")
            else:
                delays.append(snooped - start)
    return delays, missing


def grant_delays(env, requests, mark):
    """Cycles from each get-ownership on the REQ pins to its grant, None where none came yet."""
    found = []
    for asker in sorted({asker for asker, _, _ in requests}):
        lines = {line for a, line, _ in requests if a == asker}
        found += [None if r["done"] is None else r["done"] - r["sent"] for r in answers(env.core, asker, start=mark)
                  if r["kind"] == "grant" and r["line"] in lines]
    return found


# READ STREAMS
async def read_stream(env, readers, pool, count, gap, among=(), gift=None):
    """Read-once of fresh lines, one every gap cycles round the readers.

    among holds (agent, op, line) reads sent one after every third probe. gift is (cycle number,
    agent, pool, count): credits let through a hold once that many probes are out.
    """
    mark = len(env.core.flit_log)
    start = env.cycle
    among = list(among)
    for number in range(count):
        ask(env, readers[number % len(readers)], OP_RD_ONCE, pool.take()[0])
        if among and number % 3 == 2:
            ask(env, *among.pop(0))
        if gift is not None and number == gift[0]:
            give(env.core, *gift[1:])
        await env.cycles(gap)
    return mark, start


def read_figures(env, readers, mark, since):
    """Per reader the latencies of its reads sent from since, and the unanswered count and data rate."""
    latency, open_count, sent, done = {}, 0, [], []
    for a in readers:
        records = [r for r in answers(env.core, a, since=since, start=mark) if r["kind"] == "read"]
        latency[a] = [r["done"] - r["sent"] for r in records if r["done"] is not None]
        open_count += sum(r["done"] is None for r in records)
        sent += [r["sent"] for r in records]
        done += [r["done"] for r in records if r["done"] is not None]
    rate = 2 * len(done) / (max(done) - min(sent) + 1) if done else 0.0
    return latency, open_count, rate


def spread(values):
    count, mean, most = figures(values)
    return "none answered" if not count else f"{count} answered, mean {mean}, max {most}"
