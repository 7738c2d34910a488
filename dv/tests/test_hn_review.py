import random

import cocotb

from dv.env.hn_ext import HFC, ExtEnv, srsp_hold, srsp_release
from dv.env.hn_scenarios import completed, hot_lines, own_line, quiet_cpus, set_mates
from dv.model.hn_flit import (
    FULL_MASK,
    LINE_BYTES,
    NUM_SETS,
    NUM_WAYS,
    OP_GET_OWN,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_WR_LINE,
    Msg,
    line_halves,
    op_name,
)

LIMIT_US = 600
WALK_LIMIT = 8240  # cycles from a link going down to the end of its walk
SET_BASE = 0x100_0000


def fresh_set(number):
    """NUM_WAYS + 2 lines of one snoop filter set, a different set for each number."""
    return set_mates(NUM_WAYS + 2, base=SET_BASE + LINE_BYTES * (3 * number + 1))


async def own_all(env, cpu, lines):
    for line in lines:
        assert cpu.request(OP_RD_UNIQUE, line)
    await env.wait_for(lambda: all(line in cpu.cache for line in lines), 4000, f"agent {cpu.index} owning lines")


async def hold_ways(env, holder, asker, lines):
    """holder owns the lines and defers its write-backs, so asker's get-ownership holds every way of them."""
    await own_all(env, holder, lines)
    holder.hold = set(lines)
    for line in lines:
        assert asker.request(OP_GET_OWN, line, new_data=bytes([0x11 * (asker.index + 1)]) * LINE_BYTES)
    await env.wait_for(lambda: len(holder.deferred) == len(lines), 3000, "every held way's owner snooped")


def snooped_agents(env, line, since):
    return [agent for _, agent in env.core.snoops_of(line, since)]


# HN1
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hn1_release_during_eviction(dut):
    """Release-class messages on a line under eviction while another request wants a way of the set (HN1)."""
    env = ExtEnv(dut, seed=121, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2, cpu3 = env.cpu(1), env.cpu(2), env.cpu(3)
    evictions = await env.reg("EVICT_COUNT")
    for number, offset in enumerate((0, 1, 2, 3, 5, 8)):
        lines = fresh_set(number)
        await own_all(env, cpu1, lines[:NUM_WAYS])
        since = env.cycle
        count2, count3 = len(cpu2.completed), len(cpu3.completed)
        assert cpu2.request(OP_GET_OWN, lines[NUM_WAYS], new_data=bytes([number]) * LINE_BYTES)
        await env.cycles(offset)
        # The owner gives up two of its lines on its own, crossing the eviction's snoop.
        for line in lines[number % 4:number % 4 + 2]:
            if line in cpu1.cache:
                cpu1.write_back(line)
        assert cpu3.request(OP_RD_SHARED, lines[NUM_WAYS + 1])
        await completed(env, cpu2, OP_GET_OWN, lines[NUM_WAYS], count2)
        await completed(env, cpu3, OP_RD_SHARED, lines[NUM_WAYS + 1], count3)
        victims = [line for line in lines[:NUM_WAYS] if 1 in snooped_agents(env, line, since)]
        dut._log.info("offset %d: lines of agent 1 snooped %d", offset, len(victims))
        env.core.write_back_all()
        await env.wait_for(env.core.idle, 3000, "set written back")
    counted = await env.reg("EVICT_COUNT") - evictions
    dut._log.info("evictions counted %d, seen by the model %d", counted, env.model.stats["evictions"])
    assert counted >= 1, "no eviction in six full sets"
    await env.finish()


# HN2
async def use_up_dato_credits(env, agent, base):
    """The agent stops returning DAT out credits and reads until the home holds none of them."""
    cpu, port = env.cpu(agent), env.ports[agent]
    await env.wait_for(lambda: not port.owed["dato"], 200, f"agent {agent}'s DAT out credits returned")
    env.core.credit_hold[agent].add("dato")
    for line in hot_lines(8, base=base):
        assert cpu.request(OP_RD_ONCE, line)
    await env.wait_for(lambda: not cpu.outstanding, 2000, f"16 beats taking every DAT out credit of agent {agent}")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hn2_snoop_overtakes_data(dut):
    """A snoop overtakes read-shared and read-unique data that wait for DAT out credits (HN2, A1, A2)."""
    env = ExtEnv(dut, seed=122, send_stall=0.0, credit_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    overtaken, unique_reads = {}, []
    for number, (op, other) in enumerate(((OP_RD_SHARED, OP_GET_OWN), (OP_RD_UNIQUE, OP_RD_SHARED))):
        await use_up_dato_credits(env, 1, 0x110_0000 + number * 0x1000)
        line = hot_lines(1, base=0x111_0000 + number * 0x1000)[0]
        since = env.cycle
        assert cpu1.request(op, line)
        await env.cycles(60)
        assert line in cpu1.outstanding, "data left without a DAT out credit"
        count = len(cpu2.completed)
        if other == OP_GET_OWN:
            assert cpu2.request(other, line, new_data=bytes([0x77]) * LINE_BYTES)
        else:
            assert cpu2.request(other, line)
        for _ in range(300):
            if 1 in snooped_agents(env, line, since):
                break
            await env.step()
        if other == OP_GET_OWN and 1 in snooped_agents(env, line, since):
            await completed(env, cpu2, other, line, count)
        await env.cycles(20)
        early = [c for c, a, ch, _ in env.core.flit_log if a == 1 and ch == "dato" and c >= since]
        assert not early, "agent 1 got data while it held no DAT out credit"
        env.core.credit_hold[1].discard("dato")
        await env.wait_for(lambda: line not in cpu1.outstanding, 500, "agent 1's data after its credits came back")
        got = await completed(env, cpu2, other, line, count)
        beats = min(c for c, a, ch, _ in env.core.flit_log if a == 1 and ch == "dato" and c >= since)
        snoops = [c for c, a in env.core.snoops_of(line, since) if a == 1]
        assert snoops, "agent 1 was never snooped"
        overtaken[op_name(op)] = snoops[0] < beats
        assert line not in cpu1.cache, "agent 1 kept a copy of a line snooped before its data (A1, A2)"
        if op == OP_RD_UNIQUE:
            unique_reads.append((line, got))
        dut._log.info("%s of agent 1 with %s of agent 2: snoop at %d, data at %d", op, other, snoops[0], beats)
    env.core.credit_hold[1].clear()
    # Grant waiting for an RSP credit
    port1 = env.ports[1]
    await env.wait_for(lambda: not port1.owed["rsp"], 200, "agent 1's RSP credits returned")
    env.core.credit_hold[1].add("rsp")
    for line in hot_lines(16, base=0x113_0000):
        assert cpu1.request(OP_GET_OWN, line, new_data=bytes(LINE_BYTES))
    await env.wait_for(lambda: not cpu1.outstanding, 2000, "16 grants taking every RSP credit of agent 1")
    line = hot_lines(1, base=0x114_0000)[0]
    since = env.cycle
    assert cpu1.request(OP_GET_OWN, line, new_data=bytes([0x99]) * LINE_BYTES)
    await env.cycles(60)
    assert line in cpu1.outstanding, "a grant left without an RSP credit"
    count = len(cpu2.completed)
    assert cpu2.request(OP_RD_SHARED, line)
    for _ in range(300):
        if 1 in snooped_agents(env, line, since):
            break
        await env.step()
    env.core.credit_hold[1].discard("rsp")
    await completed(env, cpu2, OP_RD_SHARED, line, count)
    grant = min(c for c, _, _ in env.core.flits("rsp", agent=1, line=line, since=since))
    snoops = [c for c, a in env.core.snoops_of(line, since) if a == 1]
    assert snoops, "agent 1 was never snooped"
    overtaken[op_name(OP_GET_OWN)] = snoops[0] < grant
    dut._log.info("get-ownership of agent 1 with read-shared of agent 2: snoop at %d, grant at %d", snoops[0], grant)
    await env.finish()
    for line, got in unique_reads:
        assert got == env.memory.line(line), "the read behind a read-unique missed the owner's write-line (A2)"
    # The specification lets a snoop overtake such data but does not make the home send it first.
    dut._log.info("snoop ahead of the waiting answer: %s", overtaken)


# MURPHI C1
async def c1_full_set(env, number):
    """Seven ways held by get-ownerships waiting on deferred write-backs; the eighth line V owned by agent 3."""
    cpu1, cpu2, cpu3 = env.cpu(1), env.cpu(2), env.cpu(3)
    lines = fresh_set(20 + number)
    await hold_ways(env, cpu1, cpu2, lines[:NUM_WAYS - 1])
    victim = lines[NUM_WAYS - 1]
    await own_line(env, cpu3, victim)
    return lines, victim, lines[NUM_WAYS]


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def c1_victim_with_request_in_h5(dut):
    """Set full, the owner's request of V waits under H5 while another line's request can only pick V."""
    env = ExtEnv(dut, seed=123, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu3, bridge = env.cpu(1), env.cpu(3), env.bridge
    timeline, early = [], []
    for number, delay in enumerate((2, 10, 40)):
        _, victim, other = await c1_full_set(env, number)
        since = env.cycle
        count = len(cpu3.completed)
        assert cpu3.request(OP_RD_SHARED, victim)
        await env.cycles(delay)
        bridge.write(other, bytes([0xB0 + number]) * LINE_BYTES, FULL_MASK, domain=1, ordered=False)
        await env.cycles(delay)
        if victim in cpu3.cache:
            cpu3.cache[victim][1] = bytes([0xC1, number]) * (LINE_BYTES // 2)
            cpu3.cache[victim][2] = True
            written = cpu3.cache[victim][1]
            cpu3.write_back(victim)
        else:
            written = None
        got = await completed(env, cpu3, OP_RD_SHARED, victim, count)
        assert written is None or got == written, "the read-shared that waited under H5 missed its own write-line"
        await env.wait_for(lambda: not bridge.trackers, 3000, "the bridge's write of the ninth line")
        request = min(c for c, _, _ in env.core.flits("req", agent=3, op=OP_RD_SHARED, line=victim, since=since))
        ninth = min(c for c, _, _ in env.core.flits("req", agent=0, op=OP_GET_OWN, line=other, since=since))
        answer = min(c for c, a, ch, _ in env.core.flit_log if a == 3 and ch == "dato" and c > request)
        release = min(c for c, _, _ in env.core.flits("req", agent=3, op=OP_WR_LINE, line=victim, since=since))
        snoops = env.core.snoops_of(victim, since)
        grant = [c for c, _, _ in env.core.flits("rsp", agent=0, line=other, since=since)]
        timeline.append(f"delay {delay}: read-shared of V {request}, get-ownership of the ninth line {ninth}, "
                        f"write-line of V {release}, snoops of V {snoops}, data of V {answer}, ninth grant {grant}")
        dut._log.info(timeline[-1])
        if any(cycle < answer for cycle, _ in snoops):
            early.append(timeline[-1])
        cpu1.unhold()
        env.core.write_back_all()
        await env.wait_for(env.core.idle, 4000, "set written back")
    await env.finish()
    # The eviction of V runs after the request of V (Where requests meet), so V is snooped only after
    # that request has its data.
    assert not early, "V was snooped while its own request waited under H5: " + "; ".join(early)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def c1_victim_with_request_not_decided(dut):
    """Set full, a request of V just admitted while another line's request picks V as victim."""
    env = ExtEnv(dut, seed=124, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2, bridge = env.cpu(1), env.cpu(2), env.bridge
    for number, offset in enumerate((-2, -1, 0, 1, 2, 4)):
        _, victim, other = await c1_full_set(env, 10 + number)
        since = env.cycle
        count = len(cpu2.completed)
        if offset < 0:
            bridge.write(other, bytes([0xD0 + number]) * LINE_BYTES, FULL_MASK, domain=1, ordered=False)
            await env.cycles(-offset)
            assert cpu2.request(OP_RD_SHARED, victim)
        else:
            assert cpu2.request(OP_RD_SHARED, victim)
            await env.cycles(offset)
            bridge.write(other, bytes([0xD0 + number]) * LINE_BYTES, FULL_MASK, domain=1, ordered=False)
        await completed(env, cpu2, OP_RD_SHARED, victim, count)
        await env.wait_for(lambda: not bridge.trackers, 3000, "the bridge's write of the ninth line")
        answer = min(c for c, a, ch, _ in env.core.flit_log if a == 2 and ch == "dato" and c >= since)
        dut._log.info("offset %d: snoops of V %s, data of V to agent 2 at %d, ninth grant %s", offset,
                      env.core.snoops_of(victim, since), answer,
                      [cycle for cycle, _, _ in env.core.flits("rsp", agent=0, line=other, since=since)])
        cpu1.unhold()
        env.core.write_back_all()
        await env.wait_for(env.core.idle, 4000, "set written back")
    await env.finish()


# MURPHI C2
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def c2_release_crosses_snoop(dut):
    """The owner's release crosses the snoop of a read-shared: release applied first, PENDING second."""
    env = ExtEnv(dut, seed=125, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    crossed = 0
    crossings = [(offset, hold) for offset in (-2, 0, 1, 2, 3, 4, 6) for hold in (0, 8)]
    for number, (offset, hold) in enumerate(crossings):
        line = hot_lines(1, base=0x120_0000 + number * LINE_BYTES * 5)[0]
        await own_line(env, cpu1, line)
        cpu1.cache[line][2] = False
        since = env.cycle
        count = len(cpu2.completed)
        if hold:
            srsp_hold(env.core, 1)
        if offset < 0:
            cpu1.write_back(line)
            await env.cycles(-offset)
            assert cpu2.request(OP_RD_SHARED, line)
        else:
            assert cpu2.request(OP_RD_SHARED, line)
            await env.cycles(offset)
            cpu1.write_back(line)
        await env.cycles(hold)
        srsp_release(env.core, 1)
        await completed(env, cpu2, OP_RD_SHARED, line, count)
        release = [c for c, _, _ in env.core.flits("req", agent=1, op=OP_RELEASE, line=line, since=since)]
        answers = [(c, m.pending) for c, _, m in env.core.flits("srsp", agent=1, line=line, since=since)]
        if answers and answers[0][1] and release and release[0] < answers[0][0]:
            crossed += 1
    dut._log.info("%d of 14 offsets had the release ahead of a PENDING answer", crossed)
    assert crossed >= 1, "no offset made the release cross the snoop"
    await env.finish()


# MURPHI C3
async def walk_time(env, agent):
    port = env.ports[agent]
    ups = len(env.core.ups[agent])
    port.drop()
    dropped = env.cycle + 1
    await env.wait_for(lambda: not port.ack_seen, 200, f"agent {agent} acknowledge low")
    port.rejoin(env.cycle)
    await env.wait_for(lambda: len(env.core.ups[agent]) > ups, WALK_LIMIT + 2000, f"agent {agent} back up")
    return env.core.ups[agent][-1] - dropped


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def c3_walk_bound_under_stream(dut):
    """Link-down of agent 3 with the others streaming on one bank of the filter: the walk's bound holds."""
    stride = 4 * LINE_BYTES
    lines = [0x130_0000 + stride * index for index in range(NUM_SETS // 4)]
    env = ExtEnv(dut, seed=126, lines=lines, cpu_rate=0.0, credit_stall=0.0, send_stall=0.0, latency=20,
                 mem_ready_stall=0.0, mem_valid_stall=0.0)
    await env.start()
    quiet_cpus(env)
    idle = await walk_time(env, 3)
    rng = random.Random(126)
    for agent in (1, 2):
        cpu = env.cpu(agent)
        cpu.lines = rng.sample(lines, 96)
        cpu.rate = 1.0
        cpu.max_outstanding = 16
    env.bridge.lines, env.bridge.rate = rng.sample(lines, 64), 0.6
    await env.cycles(300)
    busy = await walk_time(env, 3)
    stats = env.core.summary()
    dut._log.info("link-down to acknowledge: idle filter %d cycles, bank streamed %d cycles (bound %d); "
                  "traffic %s", idle, busy, WALK_LIMIT, {k: stats[k] for k in ("grants", "reads", "snoops")})
    assert idle <= WALK_LIMIT and busy <= WALK_LIMIT, \
        f"walk took {idle} cycles idle and {busy} cycles under a stream, the bound is {WALK_LIMIT}"
    await env.finish()


# CROSSINGS AND STALE MESSAGES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_line_crossing_get_ownership(dut):
    """An owner's write-line crosses another CPU's get-ownership of the line at offsets -3 to 3 (PENDING)."""
    env = ExtEnv(dut, seed=127, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    pending = 0
    for number, offset in enumerate(range(-3, 4)):
        line = hot_lines(1, base=0x140_0000 + number * 0x1000)[0]
        data = await own_line(env, cpu1, line)
        new = bytes([0x40 + number]) * LINE_BYTES
        since = env.cycle
        count = len(cpu2.completed)
        if offset < 0:
            cpu1.write_back(line)
            await env.cycles(-offset)
            assert cpu2.request(OP_GET_OWN, line, new_data=new)
        else:
            assert cpu2.request(OP_GET_OWN, line, new_data=new)
            await env.cycles(offset)
            if line in cpu1.cache:
                cpu1.write_back(line)
        await completed(env, cpu2, OP_GET_OWN, line, count)
        await env.wait_for(lambda: not cpu1.wr_pending, 500, "agent 1's write-ack")
        pending += sum(m.pending for _, _, m in env.core.flits("srsp", agent=1, line=line, since=since))
        assert cpu2.cache[line][1] == new
        env.core.write_back_all()
        await env.wait_for(env.core.idle, 2000, "writes done")
        assert env.memory.line(line) == new and data != new
    stale = await env.reg("STALE_COUNT")
    dut._log.info("PENDING answers of the owner: %d", pending)
    assert stale == 0, f"STALE_COUNT {stale}: a crossing write-line from the owner counted as stale"
    assert pending >= 1, "no offset had the owner answer PENDING"
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def stale_write_line_and_release(dut):
    """Write-lines and releases from agents that are not the owner: error write-ack, counted, logged."""
    env = ExtEnv(dut, seed=128, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    bridge, cpu1, cpu2 = env.bridge, env.cpu(1), env.cpu(2)
    free, owned = 0x150_0000, 0x150_0040
    before = env.memory.line(free)
    data = await own_line(env, cpu1, owned)
    since = env.cycle
    bridge.send_raw_write(free, bytes([0xEE]) * LINE_BYTES)
    bridge.send_raw_release(free)
    bridge.send_raw_write(owned, bytes([0xEF]) * LINE_BYTES, domain=5)
    await env.wait_for(lambda: not bridge.acks, 2000, "write-acks of the stale write-lines")
    cpu2.port.send_req(Msg(OP_RELEASE, txn=0, addr=owned))
    assert [entry[4] for entry in bridge.ack_log] == [True, True], "stale write-lines must get err (H4)"
    await env.cycles(20)
    stale = await env.reg("STALE_COUNT")
    assert stale == 4, f"STALE_COUNT {stale} after two stale write-lines and two stale releases"
    codes = env.faults.codes(since)
    assert codes.count(HFC["STALE"]) == 4, f"fault events {codes}"
    first = await env.reg("FAULT_FIRST")
    assert first == 0x8000_0000 | HFC["STALE"], f"FAULT_FIRST {first:#x}: the bridge's stale write-line first"
    count = len(cpu2.completed)
    since = env.cycle
    assert cpu2.request(OP_RD_SHARED, owned)
    got = await completed(env, cpu2, OP_RD_SHARED, owned, count)
    assert 1 in snooped_agents(env, owned, since), "the owner was not snooped after stale messages on its line"
    assert got == data, "the reader did not get the owner's bytes after stale messages on the line"
    await env.clear_faults()
    await env.finish()
    assert env.memory.line(free) == before, "a stale write-line reached memory"


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def h10_and_h11(dut):
    """A write-line with a data parity error (H10) starts a refusal of its domain (H11) until link-down."""
    env = ExtEnv(dut, seed=129, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    bridge, cpu3 = env.bridge, env.cpu(3)
    lines = hot_lines(10, base=0x160_0000)
    before = {line: env.memory.line(line) for line in lines}

    def done():
        return not bridge.trackers and not bridge.acks

    def errors_of(chosen):
        found = {entry[5]: entry[4] for entry in bridge.ack_log}
        return [found.get(line) for line in chosen]

    since = env.cycle
    bridge.write(lines[0], bytes([1]) * LINE_BYTES, domain=2, ordered=True, bad_beat=1)
    bridge.write(lines[1], bytes([2]) * LINE_BYTES, domain=2, ordered=True)
    bridge.write(lines[2], bytes([3]) * LINE_BYTES, domain=2, ordered=True)
    bridge.write(lines[3], bytes([4]) * LINE_BYTES, domain=2, ordered=False)
    bridge.write(lines[4], bytes([5]) * LINE_BYTES, domain=3, ordered=True)
    await env.wait_for(done, 3000, "writes of domains 2 and 3")
    assert errors_of(lines[:5]) == [True, True, True, False, False], f"write-ack errors {errors_of(lines[:5])}"
    seen = await env.wait_fault(HFC["DATI_DATA_PAR"], since)
    beats = [c for c, a, ch, _ in env.core.flit_log if a == 0 and ch == "dati" and c >= since]
    assert seen - beats[1] <= 16, f"data parity reported {seen - beats[1]} cycles after the beat"
    refused = await env.reg("REFUSE_COUNT")
    assert refused == 2, f"REFUSE_COUNT {refused} after two write-lines behind the failed one"
    for line in lines[:3]:
        count = len(cpu3.completed)
        assert cpu3.request(OP_RD_ONCE, line)
        got = await completed(env, cpu3, OP_RD_ONCE, line, count)
        assert got == before[line], f"a failed or refused write reached {line:#x}"
    # Stale ordered write-line
    bridge.send_raw_write(lines[5], bytes([6]) * LINE_BYTES, domain=4, ordered=True)
    bridge.write(lines[6], bytes([7]) * LINE_BYTES, domain=4, ordered=True)
    await env.wait_for(done, 3000, "domain 4")
    assert errors_of(lines[5:7]) == [True, True], "a stale ordered write-line must start a refusal (H11)"
    assert await env.reg("REFUSE_COUNT") == 3
    port = env.ports[0]
    ups = len(env.core.ups[0])
    port.drop()
    await env.wait_for(lambda: not port.ack_seen, 9000, "bridge acknowledge low")
    port.rejoin(env.cycle + 4)
    await env.wait_for(lambda: len(env.core.ups[0]) > ups, 9000, "bridge link back")
    bridge.write(lines[7], bytes([8]) * LINE_BYTES, domain=2, ordered=True)
    bridge.write(lines[8], bytes([9]) * LINE_BYTES, domain=4, ordered=True)
    await env.wait_for(done, 3000, "writes after the link cycle")
    assert errors_of(lines[7:9]) == [False, False], "a refusal outlived the link going down"
    await env.clear_faults()
    await env.finish()
    assert env.memory.line(lines[7]) == bytes([8]) * LINE_BYTES


# LINK-DOWN WITH WORK AT THE AGENT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_down_with_snoops_lines_and_half_write(dut):
    """Agent 1 drops its link with snoops outstanding, lines owned and a write-line half received."""
    env = ExtEnv(dut, seed=130, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2, cpu3 = env.cpu(1), env.cpu(2), env.cpu(3)
    a_line, b_line, c_line, d_line = hot_lines(4, base=0x170_0000)
    for line in (a_line, b_line, d_line):
        await own_line(env, cpu1, line)
    count = len(cpu1.completed)
    assert cpu1.request(OP_RD_SHARED, c_line)
    await completed(env, cpu1, OP_RD_SHARED, c_line, count)
    old = {line: env.memory.line(line) for line in (b_line, d_line)}
    srsp_hold(env.core, 1)
    since = env.cycle
    count2, count3 = len(cpu2.completed), len(cpu3.completed)
    assert cpu2.request(OP_GET_OWN, a_line, new_data=bytes([0xA2]) * LINE_BYTES)
    assert cpu3.request(OP_GET_OWN, c_line, new_data=bytes([0xC3]) * LINE_BYTES)
    await env.wait_for(lambda: {1} <= set(snooped_agents(env, a_line, since)) and
                       {1} <= set(snooped_agents(env, c_line, since)), 300, "both snoops at agent 1")
    # Half a write-line
    data = cpu1.cache.pop(b_line)[1]
    txn = 99
    cpu1.port.send_req(Msg(OP_WR_LINE, txn=txn, addr=b_line, mask=FULL_MASK))
    cpu1.port.dati_q.append((txn, 0, line_halves(data)[0], False))
    await env.wait_for(lambda: not cpu1.port.dati_q and not cpu1.port.rel_q, 100, "half a write-line sent")
    await env.cycles(10)
    port = env.ports[1]
    ups = len(env.core.ups[1])
    port.drop()
    await env.wait_for(lambda: not port.ack_seen, 200, "agent 1 acknowledge low")
    srsp_release(env.core, 1)
    port.rejoin(env.cycle + 4)
    await completed(env, cpu2, OP_GET_OWN, a_line, count2)
    await completed(env, cpu3, OP_GET_OWN, c_line, count3)
    await env.wait_for(lambda: len(env.core.ups[1]) > ups, 9000, "agent 1 back up")
    since = env.cycle
    for line in (b_line, d_line):
        count = len(cpu2.completed)
        assert cpu2.request(OP_RD_SHARED, line)
        got = await completed(env, cpu2, OP_RD_SHARED, line, count)
        assert got == old[line], f"{line:#x} does not hold what memory held before agent 1's link went down"
        assert 1 not in snooped_agents(env, line, since), "agent 1 still recorded after its link went down"
    await env.finish()
    assert env.memory.line(b_line) == old[b_line], "half a write-line reached memory"
