import random

from dv.env.hn_core import AGENT_OFFLINE
from dv.model.hn_agents import HOME_POOLS, CpuAgent
from dv.model.hn_flit import (
    FULL_MASK,
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    NUM_SETS,
    RESP_DECERR,
    RESP_SLVERR,
    NUM_WAYS,
    merge_bytes,
    set_of,
)

HOT_BASE = 0x20_0000
WIDE_BASE = 0x400_0000
SET_STRIDE = NUM_SETS * LINE_BYTES  # lines this far apart share a set
GRANT_LIMIT = 12  # cycles from a get-ownership on the REQ pins to its grant on the RSP pins
ID, STATUS, LINK_STATUS = 0x000, 0x004, 0x008
WALK_OVER = 1040  # cycles from the end of reset to the end of the reset walk
UP_SLACK = 8  # the internal reset ends two edges after rst_ni, and the acknowledge leaves a register
ID_FOUR_AGENTS = 0xCB20_0401


def hot_lines(count=6, base=HOT_BASE):
    return [base + LINE_BYTES * index for index in range(count)]


def wide_lines(count=600):
    return [WIDE_BASE + LINE_BYTES * 37 * index for index in range(count)]


def set_mates(count, base=0x80_0000):
    return [base + SET_STRIDE * index for index in range(count)]


def crowded_lines(sets=2, per_set=12):
    """Lines packed into a few sets, so that requests keep evicting one another."""
    return [line for number in range(sets) for line in set_mates(per_set, base=0xC0_0000 + LINE_BYTES * number)]


# RANDOM TRAFFIC
async def random_traffic(bench, cycles, bridge_rate, lines):
    await bench.start()
    bench.core.agents[0].lines = list(lines)
    bench.core.agents[0].rate = bridge_rate
    await bench.cycles(cycles)
    stats = await bench.finish()
    assert stats["grants"] + stats["reads"] > 0, "no traffic was answered"
    return stats


# HELPERS
async def completed(bench, agent, op, line, since_count, limit=3000):
    """Waits until agent has finished one more op on line; returns the data it got."""
    def found():
        return [item for item in agent.completed[since_count:] if item[1] == op and item[2] == line]

    await bench.wait_for(lambda: found(), limit, f"{op} on {line:#x} by agent {agent.index}")
    return found()[0][3]


async def own_line(bench, cpu, line, data=None):
    """CPU gets line owned with data of its own (read-unique), and returns the data it holds."""
    count = len(cpu.completed)
    assert cpu.request(OP_RD_UNIQUE, line)
    await completed(bench, cpu, OP_RD_UNIQUE, line, count)
    if data is not None:
        cpu.cache[line][1] = data
    return cpu.cache[line][1]


def quiet_cpus(bench):
    for agent in bench.core.agents:
        if isinstance(agent, CpuAgent):
            agent.rate = 0.0


# READ OF A LINE WHOSE WRITE IS ON ITS WAY TO MEMORY
async def read_behind_write(bench):
    await bench.start()
    quiet_cpus(bench)
    cpu1, cpu2, cpu3 = (bench.core.agents[a] for a in (1, 2, 3))
    rng = random.Random(31)
    for number, line in enumerate(hot_lines(12, base=0x30_0000)):
        data = rng.randbytes(LINE_BYTES)
        await own_line(bench, cpu1, line, data)
        cpu1.cache[line][2] = True
        reader, op = (cpu2, OP_RD_SHARED) if number % 2 else (cpu3, OP_RD_ONCE)
        count = len(reader.completed)
        gap = number % 4
        cpu1.write_back(line)
        await bench.cycles(gap)
        assert reader.request(op, line)
        got = await completed(bench, reader, op, line, count)
        assert got == data, f"read of {line:#x} after its write-back returned older bytes"
    bridge = bench.core.agents[0]
    for number, line in enumerate(hot_lines(6, base=0x31_0000)):
        mask = rng.getrandbits(64) | 1
        data = rng.randbytes(LINE_BYTES)
        old = bench.core.memory.line(line)
        bridge.write(line, data, mask, domain=1, ordered=True)
        await bench.wait_for(lambda: not bridge.trackers, 2000, "bridge commit")
        count = len(cpu2.completed)
        assert cpu2.request(OP_RD_ONCE, line)
        got = await completed(bench, cpu2, OP_RD_ONCE, line, count)
        assert got == merge_bytes(old, data, mask), f"read-once of {line:#x} missed the bridge's masked write"
    await bench.finish()


# A WRITE-LINE CROSSING ANOTHER AGENT'S GET-OWNERSHIP
async def write_crossing_get_own(bench):
    await bench.start()
    quiet_cpus(bench)
    cpu1, bridge = bench.core.agents[1], bench.core.agents[0]
    srsp_before = len(bench.core.flits("srsp", agent=1))
    rng = random.Random(32)
    expected = {}
    for number, line in enumerate(hot_lines(10, base=0x40_0000)):
        data = rng.randbytes(LINE_BYTES)
        await own_line(bench, cpu1, line, data)
        cpu1.cache[line][2] = True
        bridge_data, mask = rng.randbytes(LINE_BYTES), rng.getrandbits(64) | 1 << 63
        offset = number % 5 - 2
        if offset < 0:
            cpu1.write_back(line)
            await bench.cycles(-offset)
            bridge.write(line, bridge_data, mask, domain=2, ordered=bool(number % 2))
        else:
            bridge.write(line, bridge_data, mask, domain=2, ordered=bool(number % 2))
            await bench.cycles(offset)
            if line in cpu1.cache:
                cpu1.write_back(line)
        expected[line] = merge_bytes(data, bridge_data, mask)
    await bench.wait_for(lambda: not bridge.trackers and not bridge.acks, 5000, "bridge writes acknowledged")
    # A CPU asking for a line the bridge has just committed meets the bridge's PENDING.
    cpu2 = bench.core.agents[2]
    for line in hot_lines(6, base=0x41_0000):
        data = rng.randbytes(LINE_BYTES)
        bridge.write(line, data, FULL_MASK, domain=3, ordered=False)
        await bench.wait_for(lambda: not bridge.trackers, 2000, "bridge commit")
        count = len(cpu2.completed)
        assert cpu2.request(OP_RD_UNIQUE, line)
        await completed(bench, cpu2, OP_RD_UNIQUE, line, count)
        expected[line] = None
    await bench.finish()
    for line, data in expected.items():
        if data is not None:
            assert bench.core.memory.line(line) == data, f"line {line:#x} does not hold both writes in order"
    pending = [msg for _, _, msg in bench.core.flits("srsp", agent=1)[srsp_before:] if msg.pending]
    return {"cpu_pending": len(pending), "bridge_pending": bench.core.agents[0].stats["pending"]}


# STALE RELEASE-CLASS MESSAGES
async def stale_messages(bench):
    await bench.start()
    quiet_cpus(bench)
    bridge, cpu1, cpu2 = (bench.core.agents[a] for a in (0, 1, 2))
    free_line, owned_line = 0x50_0000, 0x50_0040
    before = bench.core.memory.line(free_line)
    bridge.send_raw_write(free_line, bytes(LINE_BYTES))
    bridge.send_raw_release(free_line)
    data = await own_line(bench, cpu1, owned_line)
    bridge.send_raw_write(owned_line, bytes(LINE_BYTES), domain=5)
    bridge.send_raw_release(owned_line)
    await bench.wait_for(lambda: not bridge.acks, 2000, "write-acks of the stale write-lines")
    assert [entry[4] for entry in bridge.ack_log] == [True, True], "stale write-lines must be answered with error"
    assert not cpu1.errors
    # The CPU still owns the line at the home, so another get-ownership snoops it.
    since = bench.core.cycle
    count = len(cpu2.completed)
    assert cpu2.request(OP_RD_SHARED, owned_line)
    await completed(bench, cpu2, OP_RD_SHARED, owned_line, count)
    assert (1 in [a for _, a in bench.core.snoops_of(owned_line, since)]), "owner not snooped after a stale release"
    await bench.finish()
    assert bench.core.memory.line(free_line) == before, "a stale write-line reached memory"
    assert bench.core.memory.line(owned_line) == data


# H10 AND H11
async def error_write_lines(bench):
    await bench.start()
    quiet_cpus(bench)
    bridge, cpu1 = bench.core.agents[0], bench.core.agents[1]
    lines = hot_lines(8, base=0x60_0000)
    before = {line: bench.core.memory.line(line) for line in lines}

    def writes_done():
        return not bridge.trackers and not bridge.acks

    def errors_of(chosen):
        found = {entry[5]: entry[4] for entry in bridge.ack_log}
        return [found.get(line) for line in chosen]

    bridge.write(lines[0], bytes([1]) * 64, domain=2, ordered=True, bad_beat=1)
    await bench.wait_for(writes_done, 2000, "write-line with bad data parity")
    bridge.write(lines[1], bytes([2]) * 64, domain=2, ordered=True)
    bridge.write(lines[2], bytes([3]) * 64, domain=2, ordered=False)
    bridge.write(lines[3], bytes([4]) * 64, domain=3, ordered=True)
    await bench.wait_for(writes_done, 3000, "writes behind the failed one")
    errors = errors_of(lines[:4])
    assert errors == [True, True, False, False], f"write-ack errors {errors}: H10 then H11 on domain 2 only"

    # Ownership ended with the error write-acks, so a CPU gets the lines without snooping the bridge.
    since = bench.core.cycle
    for line in lines[:2]:
        count = len(cpu1.completed)
        assert cpu1.request(OP_RD_ONCE, line)
        got = await completed(bench, cpu1, OP_RD_ONCE, line, count)
        assert got == before[line], f"refused or failed write reached {line:#x}"
    assert not [a for line in lines[:2] for _, a in bench.core.snoops_of(line, since) if a == 0]

    # A stale ordered write-line starts a refusal too, and only a link cycle ends it.
    bridge.send_raw_write(lines[4], bytes([5]) * 64, domain=4, ordered=True)
    bridge.write(lines[5], bytes([6]) * 64, domain=4, ordered=True)
    await bench.wait_for(writes_done, 3000, "stale ordered write and the one behind it")
    assert errors_of(lines[4:6]) == [True, True], "a stale ordered write-line must start a refusal (H11)"
    await cycle_link(bench, 0)
    bridge.write(lines[6], bytes([7]) * 64, domain=2, ordered=True)
    bridge.write(lines[7], bytes([8]) * 64, domain=4, ordered=True)
    await bench.wait_for(writes_done, 3000, "writes after the link cycle")
    assert errors_of(lines[6:8]) == [False, False], "a refusal survived the link going down"
    await bench.finish()
    assert bench.core.memory.line(lines[6]) == bytes([7]) * 64


async def cycle_link(bench, agent, hold=8):
    """Agent drops its link request, waits for the acknowledge to fall and comes back."""
    port = bench.core.ports[agent]
    port.drop()
    await bench.wait_for(lambda: not port.ack_seen, 9000, f"agent {agent} acknowledge low")
    await bench.cycles(hold)
    port.rejoin(bench.core.cycle)
    await bench.wait_for(lambda: port.up, 9000, f"agent {agent} link up again")


# A WRITE-LINE WITH NO BYTES
async def zero_mask_write(bench):
    """A write-line with an empty mask from the owner ends ownership and writes nothing."""
    await bench.start()
    quiet_cpus(bench)
    bridge, cpu = bench.core.agents[0], bench.core.agents[1]
    lines = hot_lines(4, base=0x68_0000)
    before = {line: bench.core.memory.line(line) for line in lines}
    bridge.write(lines[0], bytes([9]) * 64, FULL_MASK, domain=6, ordered=True)
    bridge.write(lines[1], bytes([7]) * 64, 0, domain=6, ordered=True)
    bridge.write(lines[2], bytes([8]) * 64, 0, domain=7, ordered=False)
    await bench.wait_for(lambda: not bridge.trackers and not bridge.acks, 3000, "write-acks")
    assert [entry[4] for entry in bridge.ack_log] == [False] * 3, f"write-acks {bridge.ack_log}"
    writes = [line for line in lines[1:3] if any(w.line == line for w in bench.core.model.writes)]
    assert not writes, f"memory writes issued for empty write-lines of {writes}"
    since = bench.core.cycle
    for line in lines[1:3]:
        count = len(cpu.completed)
        assert cpu.request(OP_GET_OWN, line, new_data=bytes(LINE_BYTES))
        await completed(bench, cpu, OP_GET_OWN, line, count)
    assert not [a for line in lines[1:3] for _, a in bench.core.snoops_of(line, since) if a == 0], \
        "the bridge was snooped for a line its empty write-line gave up"
    await bench.finish()
    assert bench.core.memory.line(lines[3]) == before[lines[3]]


# MEMORY ERRORS ON READS
async def memory_read_errors(bench):
    """RRESP errors reach the reader as err on both beats; bad R data parity is carried unchanged."""
    await bench.start()
    quiet_cpus(bench)
    cpu = bench.core.agents[2]
    memory = bench.core.memory
    lines = hot_lines(4, base=0x70_0000)
    memory.fail_read(RESP_SLVERR, lines[0])
    memory.fail_read(RESP_DECERR, lines[1])
    for line in lines[:2]:
        count = len(cpu.completed)
        assert cpu.request(OP_RD_ONCE, line)
        await completed(bench, cpu, OP_RD_ONCE, line, count)
    beats = [what for _, _, what in bench.core.flits("dato", agent=2)]
    assert [err for _, _, err in beats] == [True] * 4, f"error beats seen as {beats}"
    port = bench.core.ports[2]
    port.bad_dpar_allowed = 1
    memory.flip_rdata_parity()
    count = len(cpu.completed)
    assert cpu.request(OP_RD_SHARED, lines[2])
    await completed(bench, cpu, OP_RD_SHARED, lines[2], count)
    assert port.bad_dpar_allowed == 0, "the flipped R data parity did not reach DAT out"
    await bench.finish()


# EVICTION WHEN EVERY WAY OF A SET IS BUSY
async def full_set(bench):
    await bench.start()
    quiet_cpus(bench)
    bridge, cpu1, cpu2 = (bench.core.agents[a] for a in (0, 1, 2))
    lines = set_mates(NUM_WAYS + 1)
    assert len({set_of(line) for line in lines}) == 1
    for line in lines[:NUM_WAYS]:
        await own_line(bench, cpu1, line)
    cpu1.hold = set(lines[:NUM_WAYS])
    for line in lines[:NUM_WAYS]:
        assert cpu2.request(OP_GET_OWN, line, new_data=bytes([0x5A]) * 64)
    await bench.wait_for(lambda: len(cpu1.deferred) == NUM_WAYS, 3000, "every way's owner snooped")
    bridge.write(lines[NUM_WAYS], bytes([0xA5]) * 64, domain=1, ordered=False)
    since = bench.core.cycle
    await bench.cycles(300)
    assert not bench.core.flits("rsp", agent=0, op=OP_GRANT, since=since), \
        "a line got a way while every way of its set had a transaction in progress"
    cpu1.unhold()
    await bench.wait_for(lambda: not bridge.trackers, 5000, "the bridge's write after the set freed up")
    grants_cpu2 = [c for c, _, _ in bench.core.flits("rsp", agent=2, op=OP_GRANT, since=since)]
    grant_bridge = [c for c, _, _ in bench.core.flits("rsp", agent=0, op=OP_GRANT, since=since)]
    assert grants_cpu2 and grant_bridge and min(grants_cpu2) < grant_bridge[0]
    victims = [line for line in lines[:NUM_WAYS] if 2 in [a for c, a in bench.core.snoops_of(line, since)]]
    assert victims, "no way of the full set was evicted for the new line"
    await bench.finish()


# LINK-DOWN OF ONE AGENT AND RESET OF THE HOME
async def link_down_each_agent(bench, lines, cycles_between=600):
    await bench.start()
    bench.core.agents[0].lines = list(lines)
    bench.core.agents[0].rate = 0.2
    for agent in range(len(bench.core.ports)):
        await bench.cycles(cycles_between)
        port = bench.core.ports[agent]
        port.drop()
        await bench.wait_for(lambda: not port.ack_seen, 9000, f"agent {agent} acknowledge low")
        await bench.cycles(6)
        await first_access(bench, agent, lines[agent % len(lines)], rejoin=True)
    await bench.cycles(cycles_between)
    await bench.finish()


async def link_bring_up(bench):
    """After reset every link comes up once the reset walk is over and receives its full credit grant."""
    await bench.start()
    up = [port.up_cycle - bench.core.reset_release for port in bench.core.ports]
    assert max(up) <= WALK_OVER + UP_SLACK, f"links came up {up} cycles after reset, the walk is over after {WALK_OVER}"
    await bench.cycles(80)
    for port in bench.core.ports:
        assert port.held == HOME_POOLS, f"agent {port.index} holds {port.held} after bring-up, not {HOME_POOLS}"
    reads = [bench.core.apb(offset, write=False) for offset in (ID, STATUS, LINK_STATUS)]
    await bench.wait_for(lambda: reads[-1]["done"], 20, "register reads")
    values = [access["rdata"] for access in reads]
    assert values == [ID_FOUR_AGENTS, 1, 0xF], f"ID, STATUS and LINK_STATUS read {[hex(v) for v in values]}"
    return up


async def offline_each_agent(bench, lines, cycles_between=600, hold=200):
    """AGENT_OFFLINE takes each agent's link down in turn and keeps it down until cleared."""
    await bench.start()
    bench.core.agents[0].lines = list(lines)
    bench.core.agents[0].rate = 0.2
    for agent in range(len(bench.core.ports)):
        await bench.cycles(cycles_between)
        port = bench.core.ports[agent]
        access = bench.core.apb(AGENT_OFFLINE, 1 << agent)
        await bench.wait_for(lambda: access["done"], 10, "AGENT_OFFLINE write")
        assert not access["slverr"], "AGENT_OFFLINE write answered with PSLVERR"
        await bench.wait_for(lambda: not port.ack_seen, 9000, f"agent {agent} acknowledge low")
        await bench.wait_for(lambda: port.req, 20, f"agent {agent} request raised again")
        await bench.cycles(hold)
        assert not port.ack_seen, f"agent {agent} came back up while AGENT_OFFLINE held it"
        clear = bench.core.apb(AGENT_OFFLINE, 0)
        await first_access(bench, agent, lines[agent % len(lines)], rejoin=False)
        assert clear["done"] and not clear["slverr"]
    await bench.cycles(cycles_between)
    await bench.finish()


async def reset_mid_traffic(bench, lines, cycles=1500):
    await bench.start()
    bench.core.agents[0].lines = list(lines)
    bench.core.agents[0].rate = 0.2
    await bench.cycles(cycles)
    await bench.reset_home()
    await first_access(bench, 1, lines[0], rejoin=False)
    await bench.cycles(cycles)
    await bench.finish()


async def first_access(bench, agent, line, rejoin):
    """Queues an access so that it leaves on the first cycle the returning link allows."""
    port, who = bench.core.ports[agent], bench.core.agents[agent]
    rate, stall = who.rate, port.send_stall
    who.rate = port.send_stall = 0.0
    await bench.wait_for(lambda: not port.up and not port.ack_seen, 2000, f"agent {agent} link down")
    if rejoin:
        port.rejoin(bench.core.cycle)
    count = len(who.completed)
    if isinstance(who, CpuAgent):
        op = OP_RD_SHARED
        assert who.request(op, line)
    else:
        op = OP_RD_ONCE
        assert who.read_once(line) is not None
    await bench.wait_for(lambda: port.up and port.first_credit["acq"] is not None, 9000,
                         f"agent {agent} link up with an acquire credit")

    def sent():
        return [c for c, a, channel, _ in bench.core.flit_log if a == agent and channel == "req" and c > port.up_cycle]

    await bench.wait_for(sent, 50, f"agent {agent} first request")
    assert sent()[0] == port.first_credit["acq"] + 1, \
        f"first request left at {sent()[0]}, the first acquire credit came at {port.first_credit['acq']}"
    await completed(bench, who, op, line, count)
    who.rate, port.send_stall = rate, stall


# PERFORMANCE
async def grant_latency(bench, lines=16):
    """Get-ownership of lines nobody holds: grant on the RSP pins within 12 cycles of the request."""
    await bench.start()
    quiet_cpus(bench)
    cpu = bench.core.agents[1]
    latencies = []
    for line in hot_lines(lines, base=0x90_0000):
        count = len(cpu.completed)
        since = bench.core.cycle
        assert cpu.request(OP_GET_OWN, line, new_data=bytes(LINE_BYTES))
        await completed(bench, cpu, OP_GET_OWN, line, count, limit=500)
        req = [c for c, _, msg in bench.core.flits("req", agent=1, op=OP_GET_OWN, line=line, since=since)][0]
        grant = [c for c, _, msg in bench.core.flits("rsp", agent=1, op=OP_GRANT, line=line, since=since)][0]
        latencies.append(grant - req)
        await bench.cycles(20)
    await bench.finish()
    return latencies


async def snoop_rate(bench, lines=8):
    """A get-ownership that invalidates every other agent: SNP flits in consecutive cycles."""
    await bench.start()
    quiet_cpus(bench)
    bridge = bench.core.agents[0]
    gaps = []
    for line in hot_lines(lines, base=0xA0_0000):
        for a in (1, 2, 3):
            cpu = bench.core.agents[a]
            count = len(cpu.completed)
            assert cpu.request(OP_RD_SHARED, line)
            await completed(bench, cpu, OP_RD_SHARED, line, count)
        since = bench.core.cycle
        bridge.write(line, bytes(LINE_BYTES), FULL_MASK, domain=0, ordered=False)
        await bench.wait_for(lambda: not bridge.trackers and not bridge.acks, 2000, "bridge write")
        cycles = sorted(c for c, a in bench.core.snoops_of(line, since))
        assert len(cycles) == 3, f"{len(cycles)} snoops for a line shared by three CPUs"
        gaps.append(max(b - a for a, b in zip(cycles, cycles[1:])))
    await bench.finish()
    return gaps

