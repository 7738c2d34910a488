import random

import cocotb

from dv.env.hn_ext import HFC, ExtEnv
from dv.env.hn_scenarios import completed, hot_lines, own_line, quiet_cpus
from dv.model.hn_flit import (
    LINE_BYTES,
    OP_GET_OWN,
    OP_LOCK,
    OP_LOCK_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_UNLOCK,
)

LIMIT_US = 400
WINDOW_PAGE = 0x7F00
LOCK_BASE_ADDR = WINDOW_PAGE << 12
GRANT_LIMIT = 8  # cycles from the lock or unlock flit to the lock-grant on the RSP pins
WRITE_ENTRIES = 32


def lock_line(index):
    return LOCK_BASE_ADDR + LINE_BYTES * index


async def lock_bench(dut, seed, **options):
    env = ExtEnv(dut, seed=seed, **options)
    await env.start()
    quiet_cpus(env)
    await env.set_lock_window(WINDOW_PAGE, WINDOW_PAGE)
    return env


def flit_cycle(env, agent, op, line, since):
    found = [cycle for cycle, _, _ in env.core.flits("req", agent=agent, op=op, line=line, since=since)]
    assert found, f"no {op} flit of agent {agent} for {line:#x} since cycle {since}"
    return found[0]


async def granted(env, agent, ticket, limit=300):
    await env.wait_for(lambda: ticket["grant"] is not None, limit,
                       f"lock-grant txn={ticket['txn']} of {ticket['line']:#x} to agent {agent}")
    return ticket["grant"]


async def sent(env, agent, op, line, since):
    """Waits until the agent's flit is on the REQ pins, so that the next message goes out behind it."""
    await env.wait_for(lambda: env.core.flits("req", agent=agent, op=op, line=line, since=since), 200,
                       f"agent {agent} flit {op} for {line:#x}")


async def take(env, agent, line):
    """Lock with nobody ahead; returns the cycles from the lock flit to its lock-grant."""
    since = env.cycle
    ticket = env.client(agent).lock(line)
    cycle, _, _, err = await granted(env, agent, ticket)
    assert not err, f"lock {line:#x} of agent {agent} refused inside the window"
    return cycle - flit_cycle(env, agent, OP_LOCK, line, since)


async def counters(env):
    return await env.reg("LOCK_GRANT_COUNT"), await env.reg("LOCK_ERR_COUNT")


async def settle_locks(env):
    await env.wait_for(env.locks.settled, 500, "every decided lock-grant seen")
    await env.cycles(8)


class Contender:
    """One agent taking locks over and over: lock, hold, unlock, with up to `depth` locks at a time."""

    def __init__(self, env, agent, lines, rounds, rng, depth=1, relock=0.0):
        self.env, self.agent, self.lines, self.rng = env, agent, lines, rng
        self.client = env.client(agent)
        self.rounds = rounds
        self.depth = depth
        self.relock = relock
        self.started = 0
        self.wanted = {}  # line -> txn waiting
        self.holding = {}  # line -> cycle to unlock
        self.queued = set()  # lines of a relock queued behind the agent's own hold
        self.rest = 0

    def done(self):
        return self.started >= self.rounds and not self.wanted and not self.holding

    def tick(self, now):
        for line, ticket in list(self.wanted.items()):
            found = ticket["grant"]
            if found is not None:
                assert not found[3], f"agent {self.agent} refused on {line:#x}"
                del self.wanted[line]
                self.queued.discard(line)
                self.holding[line] = now + self.rng.randrange(12)
        for line, until in list(self.holding.items()):
            if now >= until:
                if line not in self.queued and self.started < self.rounds and self.rng.random() < self.relock:
                    # The next lock goes out ahead of the unlock and queues behind the agent's own node.
                    self.wanted[line] = self.client.lock(line)
                    self.queued.add(line)
                    self.started += 1
                del self.holding[line]
                self.client.unlock(line)
        if self.rest > now or self.started >= self.rounds:
            return
        if len(self.wanted) + len(self.holding) < self.depth:
            free = [line for line in self.lines if line not in self.wanted and line not in self.holding]
            if free:
                line = self.rng.choice(free)
                self.wanted[line] = self.client.lock(line)
                self.started += 1
                self.rest = now + self.rng.randrange(6)


async def contend(env, contenders, limit):
    for _ in range(limit):
        if all(c.done() for c in contenders):
            return
        await env.step()
        for contender in contenders:
            contender.tick(env.cycle)
    raise AssertionError(f"lock contention not finished in {limit} cycles")


def hand_off_latencies(env, since):
    """Cycles from each unlock flit to the lock-grant that it hands on, per lock line."""
    grants = sorted((cycle, msg.line) for cycle, _, msg in env.core.flits("rsp", since=since)
                    if msg.op == OP_LOCK_GRANT and not msg.err)
    unlocks = sorted((cycle, msg.line) for cycle, _, msg in env.core.flits("req", op=OP_UNLOCK, since=since))
    found = []
    for cycle, line in grants:
        before = [u for u in unlocks if u[1] == line and u[0] < cycle]
        if before:
            found.append(cycle - before[-1][0])
    return found


# TARGETS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_latency_targets(dut):
    """Lock-grant at most 8 cycles after a lock flit with no holder, and after the holder's unlock flit."""
    env = await lock_bench(dut, 71, credit_stall=0.0, send_stall=0.0)
    fresh, handed = [], []
    for number in range(8):
        for agent in range(4):
            line = lock_line(agent * 8 + number)
            fresh.append(await take(env, agent, line))
            env.client(agent).unlock(line)
            await env.cycles(3)
    for number in range(8):
        holder, waiter = number % 4, (number + 1 + number // 4) % 4
        line = lock_line(40 + number)
        await take(env, holder, line)
        ticket = env.client(waiter).lock(line)
        await env.cycles(6 + number)
        assert ticket["grant"] is None, "a lock-grant went to a waiter while the lock was held"
        since = env.cycle
        env.client(holder).unlock(line)
        cycle, _, _, _ = await granted(env, waiter, ticket)
        handed.append(cycle - flit_cycle(env, holder, OP_UNLOCK, line, since))
        env.client(waiter).unlock(line)
        await env.cycles(3)
    await settle_locks(env)
    dut._log.info("lock-grant latency with no holder: max %d, %s", max(fresh), fresh)
    dut._log.info("lock-grant latency on a hand-off: max %d, %s", max(handed), handed)
    assert max(fresh) <= GRANT_LIMIT, f"lock with no holder granted after {max(fresh)} cycles: {fresh}"
    assert max(handed) <= GRANT_LIMIT, f"hand-off granted {max(handed)} cycles after the unlock: {handed}"
    grants, errors = await counters(env)
    assert (grants, errors) == (env.locks.granted, 0), \
        f"LOCK_GRANT_COUNT {grants} and LOCK_ERR_COUNT {errors}, the pins showed {env.locks.granted} and 0"
    await env.finish()


# CONTENTION
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def every_agent_on_one_lock(dut):
    """All four agents take one lock over and over, with CPU traffic on other lines alongside."""
    lines = hot_lines(6)
    env = await lock_bench(dut, 72, lines=lines)
    for agent in (1, 2, 3):
        env.cpu(agent).rate = 0.05
    rng = random.Random(72)
    contenders = [Contender(env, agent, [lock_line(0)], 16, rng) for agent in range(4)]
    since = env.cycle
    await contend(env, contenders, 20000)
    await settle_locks(env)
    latencies = hand_off_latencies(env, since)
    dut._log.info("hand-offs %d, unlock to lock-grant max %d cycles", len(latencies), max(latencies))
    grants, errors = await counters(env)
    assert grants == env.locks.granted == 64 and errors == 0, \
        f"LOCK_GRANT_COUNT {grants}, LOCK_ERR_COUNT {errors}, lock-grants seen {env.locks.granted} of 64"
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def every_agent_on_several_locks(dut):
    """All four agents on three locks, up to three nodes each, some relocks sent ahead of the unlock."""
    env = await lock_bench(dut, 73)
    rng = random.Random(73)
    locks = [lock_line(index) for index in (1, 2, 3)]
    contenders = [Contender(env, agent, locks, 24, rng, depth=3, relock=0.2) for agent in range(4)]
    await contend(env, contenders, 30000)
    await settle_locks(env)
    grants, errors = await counters(env)
    assert grants == env.locks.granted == 96 and errors == 0, \
        f"LOCK_GRANT_COUNT {grants}, LOCK_ERR_COUNT {errors}, lock-grants seen {env.locks.granted} of 96"
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def data_written_under_the_lock(dut):
    """Each holder changes a line under the lock and unlocks; the next holder reads what it wrote."""
    env = await lock_bench(dut, 74)
    lock = lock_line(5)
    data_line = hot_lines(1, base=0x50_1000)[0]
    order = [1, 2, 3, 0, 2, 1, 3, 2]
    clients = {agent: env.client(agent) for agent in range(4)}
    expected = env.memory.line(data_line)
    for number, agent in enumerate(order):
        ticket = clients[agent].lock(lock)
        await granted(env, agent, ticket, limit=3000)
        who = env.core.agents[agent]
        entry = who.cache.get(data_line) if agent != 0 else None
        if entry is not None and entry[0] == "M":
            got = entry[1]
        elif agent == 0:
            count = len(who.completed)
            assert who.read_once(data_line) is not None
            await env.wait_for(lambda: len(who.completed) > count, 2000, "bridge read-once")
            got = who.completed[-1][3]
        else:
            who.cache.pop(data_line, None)
            count = len(who.completed)
            op = OP_RD_UNIQUE if number % 3 else OP_RD_SHARED
            assert who.request(op, data_line)
            got = await completed(env, who, op, data_line, count)
        assert got == expected, f"holder {number} (agent {agent}) read other bytes than the last holder left"
        if agent != 0 and data_line in who.cache and who.cache[data_line][0] == "M":
            expected = who.cache[data_line][1]
            if number % 2:
                who.write_back(data_line)
        clients[agent].unlock(lock)
    await settle_locks(env)
    await env.finish()


# ERRORS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def stale_unlock(dut):
    """An unlock from an agent that does not hold the lock changes nothing and is counted and logged."""
    env = await lock_bench(dut, 75)
    lock = lock_line(6)
    await take(env, 0, lock)
    ticket = env.client(2).lock(lock)
    await env.cycles(10)
    since = env.cycle
    env.client(1).unlock(lock)
    await env.cycles(20)
    assert ticket["grant"] is None, "a stale unlock handed the lock on"
    assert env.locks.holders() == {lock: 0}
    unlock_cycle = flit_cycle(env, 1, OP_UNLOCK, lock, since)
    seen = await env.wait_fault(HFC["LOCK_ERR"], since)
    assert seen - unlock_cycle <= 16, f"stale unlock logged {seen - unlock_cycle} cycles after its flit"
    first = await env.reg("FAULT_FIRST")
    assert first == (1 << 31) | 1 << 8 | HFC["LOCK_ERR"], f"FAULT_FIRST {first:#x} after a stale unlock of agent 1"
    status = await env.reg("FAULT_STATUS")
    assert status == 1 << HFC["LOCK_ERR"], f"FAULT_STATUS {status:#x}"
    env.client(0).unlock(lock)
    await granted(env, 2, ticket)
    env.client(2).unlock(lock)
    await settle_locks(env)
    grants, errors = await counters(env)
    assert (grants, errors) == (2, 1), f"LOCK_GRANT_COUNT {grants}, LOCK_ERR_COUNT {errors}: expected 2 and 1"
    assert env.locks.error_counts() == [1]
    await env.clear_faults()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def lock_node_overflow(dut):
    """A fifth lock of an agent, and a lock for a lock the agent already waits for, get err at once."""
    env = await lock_bench(dut, 76)
    agent1, agent2 = env.client(1), env.client(2)
    locks = [lock_line(10 + index) for index in range(5)]
    for line in locks[:4]:
        await take(env, 1, line)
    since = env.cycle
    ticket = agent1.lock(locks[4])
    cycle, _, _, err = await granted(env, 1, ticket)
    fifth = cycle - flit_cycle(env, 1, OP_LOCK, locks[4], since)
    assert err, "a fifth lock of one agent was granted"
    waiting = agent2.lock(locks[0])
    await env.cycles(10)
    since = env.cycle
    again = agent2.lock(locks[0])
    cycle, _, _, err = await granted(env, 2, again)
    twice = cycle - flit_cycle(env, 2, OP_LOCK, locks[0], since)
    assert err, "a second lock of a lock the agent waits for was not refused"
    assert waiting["grant"] is None, "the refused lock disturbed the waiting node"
    dut._log.info("err lock-grant after the lock flit: fifth node %d cycles, waiting twice %d cycles", fifth, twice)
    # Relock by the holder
    since = env.cycle
    agent1.unlock(locks[3])
    await sent(env, 1, OP_UNLOCK, locks[3], since)
    relock = agent1.lock(locks[1])
    await env.cycles(20)
    assert relock["grant"] is None, "a relock by the holder was granted before its unlock"
    agent1.unlock(locks[1])
    cycle, _, _, err = await granted(env, 1, relock)
    assert not err, "a relock by the holder was refused"
    agent1.unlock(locks[1])
    agent1.unlock(locks[0])
    await granted(env, 2, waiting)
    agent2.unlock(locks[0])
    agent1.unlock(locks[2])
    await settle_locks(env)
    grants, errors = await counters(env)
    assert errors == 2 and grants == env.locks.granted, \
        f"LOCK_ERR_COUNT {errors} (2 expected), LOCK_GRANT_COUNT {grants} ({env.locks.granted} seen)"
    codes = env.faults.codes()
    assert codes.count(HFC["LOCK_ERR"]) == 2, f"fault events {codes}: two lock errors expected"
    await env.clear_faults()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_refusals(dut):
    """Locks outside the window and coherent requests inside it are answered with error status."""
    env = ExtEnv(dut, seed=77)
    await env.start()
    quiet_cpus(env)
    since = env.cycle
    ticket = env.client(1).lock(lock_line(0))
    _, _, _, err = await granted(env, 1, ticket)
    assert err, "a lock was granted while the lock window is empty, as after reset"
    await env.wait_fault(HFC["RANGE"], since)
    await env.set_lock_window(WINDOW_PAGE, WINDOW_PAGE + 1)
    outside = (WINDOW_PAGE + 2) << 12
    ticket = env.client(2).lock(outside)
    _, _, _, err = await granted(env, 2, ticket)
    assert err, "a lock outside the window was granted"
    await take(env, 3, lock_line(1))
    await take(env, 3, (WINDOW_PAGE + 1) << 12 | 0xFC0)
    before = len(env.core.refused.done)
    for agent, op in ((1, OP_RD_ONCE), (2, OP_RD_SHARED), (3, OP_RD_UNIQUE), (1, OP_GET_OWN), (0, OP_RD_ONCE),
                      (0, OP_GET_OWN)):
        env.send_refused(agent, op, lock_line(2 + agent))
        await env.cycles(4)
    await env.wait_for(lambda: len(env.core.refused.done) == before + 6, 500, "six refused coherent requests")
    env.client(3).unlock(lock_line(1))
    env.client(3).unlock((WINDOW_PAGE + 1) << 12 | 0xFC0)
    await settle_locks(env)
    codes = env.faults.codes(since)
    assert codes.count(HFC["RANGE"]) == 8, f"fault events {codes}: eight HFC_RANGE expected"
    grants, errors = await counters(env)
    assert (grants, errors) == (2, 2), f"LOCK_GRANT_COUNT {grants}, LOCK_ERR_COUNT {errors}: expected 2 and 2"
    await env.clear_faults()
    await env.finish()


# LINK-DOWN
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_down_of_waiter_and_holder(dut):
    """A waiter in mid-queue drops its link, then the holder does: the queue hands on past both."""
    env = await lock_bench(dut, 78)
    lock = lock_line(20)
    other = lock_line(21)
    await take(env, 0, lock)
    tickets = {}
    for agent in (1, 2, 3):
        tickets[agent] = env.client(agent).lock(lock)
        await env.cycles(4)
    await take(env, 1, other)
    port1 = env.ports[1]
    port1.drop()
    await env.wait_for(lambda: not port1.ack_seen, 9000, "agent 1 acknowledge low")
    port1.rejoin(env.cycle + 4)
    since = env.cycle
    env.client(0).unlock(lock)
    cycle, _, _, _ = await granted(env, 2, tickets[2])
    handed = cycle - flit_cycle(env, 0, OP_UNLOCK, lock, since)
    assert handed <= GRANT_LIMIT, f"hand-off past a removed waiter took {handed} cycles"
    await env.wait_for(lambda: port1.up, 9000, "agent 1 link up again")
    tickets[1] = env.client(1).lock(lock)
    await env.cycles(10)
    port2 = env.ports[2]
    port2.drop()
    await env.wait_for(lambda: not port2.ack_seen, 9000, "agent 2 acknowledge low")
    dropped = env.cycle
    port2.rejoin(env.cycle + 4)
    cycle, _, _, _ = await granted(env, 3, tickets[3], limit=2000)
    dut._log.info("holder's link-down to the next lock-grant: %d cycles", cycle - dropped)
    await env.wait_for(lambda: port2.up, 9000, "agent 2 link up again")
    # Lock the down agent held alone
    await take(env, 2, other)
    env.client(2).unlock(other)
    env.client(3).unlock(lock)
    await granted(env, 1, tickets[1])
    env.client(1).unlock(lock)
    await settle_locks(env)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def holder_offline_by_register(dut):
    """AGENT_OFFLINE takes the holder down: the next node gets the lock, and the holder stays down."""
    env = await lock_bench(dut, 79)
    lock = lock_line(22)
    await take(env, 2, lock)
    waiter = env.client(3).lock(lock)
    await env.cycles(10)
    await env.set_reg("AGENT_OFFLINE", 1 << 2)
    await granted(env, 3, waiter, limit=2000)
    await env.cycles(200)
    assert not env.ports[2].up, "AGENT_OFFLINE let the link of agent 2 come up again"
    await env.set_reg("AGENT_OFFLINE", 0)
    await env.wait_for(lambda: env.ports[2].up, 3000, "agent 2 link up after AGENT_OFFLINE cleared")
    again = env.client(2).lock(lock)
    await env.cycles(10)
    env.client(3).unlock(lock)
    await granted(env, 2, again)
    env.client(2).unlock(lock)
    await settle_locks(env)
    await env.finish()


# REVIEW CASE HN4
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hn4_relock_with_write_entries_busy(dut):
    """Holder writes back a line, unlocks and relocks at once while every write entry is busy (HN4)."""
    env = await lock_bench(dut, 80, credit_stall=0.0, send_stall=0.0)
    cpu1 = env.cpu(1)
    lock = lock_line(30)
    own = hot_lines(1, base=0x52_0000)[0]
    fill = {2: hot_lines(20, base=0x53_0000), 3: hot_lines(20, base=0x54_0000)}
    for agent, lines in fill.items():
        cpu = env.core.agents[agent]
        for line in lines:
            assert cpu.request(OP_RD_UNIQUE, line)
    await own_line(env, cpu1, own)
    await env.wait_for(lambda: all(line in env.core.agents[a].cache for a, lines in fill.items() for line in lines),
                       3000, "forty lines owned")
    await take(env, 1, lock)
    waiter = env.client(0).lock(lock)
    env.core.hold_b = True
    aw_before = env.memory.counts["aw"]
    for agent, lines in fill.items():
        for line in lines:
            env.core.agents[agent].write_back(line)
    await env.wait_for(lambda: env.memory.counts["aw"] - aw_before >= WRITE_ENTRIES, 2000,
                       "every write entry holding a write on its way to memory")
    await env.cycles(20)
    assert env.memory.counts["aw"] - aw_before == WRITE_ENTRIES, \
        f"{env.memory.counts['aw'] - aw_before} memory writes issued with no B: more than the write entries"
    since = env.cycle
    written = cpu1.cache[own][1]
    cpu1.write_back(own)
    env.client(1).unlock(lock)
    relock = env.client(1).lock(lock)
    cycle, _, _, err = await granted(env, 0, waiter)
    assert not err
    handed = cycle - flit_cycle(env, 1, OP_UNLOCK, lock, since)
    await env.cycles(10)
    assert relock["grant"] is None, "the relock was granted ahead of the waiting node"
    since = env.cycle
    env.client(0).unlock(lock)
    cycle, _, _, err = await granted(env, 1, relock)
    again = cycle - flit_cycle(env, 0, OP_UNLOCK, lock, since)
    assert env.memory.counts["aw"] - aw_before == WRITE_ENTRIES, "a write entry came free while B was held"
    dut._log.info("every write entry busy: hand-off %d cycles, relock granted %d cycles after the unlock",
                  handed, again)
    assert max(handed, again) <= GRANT_LIMIT, \
        f"with every write entry busy, lock-grants took {handed} and {again} cycles after the unlock"
    env.core.hold_b = False
    env.client(1).unlock(lock)
    await settle_locks(env)
    await env.finish()
    assert env.memory.line(own) == written, "the holder's write-back did not reach memory"
