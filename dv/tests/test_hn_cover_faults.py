import cocotb

from dv.env.hn_ext import FAULT_LIMIT, HFC, ExtEnv
from dv.env.hn_scenarios import quiet_cpus
from dv.model.hn_flit import LINE_BYTES, OP_RD_ONCE, OP_RD_UNIQUE, OP_SNP_RSP, Msg

LIMIT_US = 600
LINK_LIMIT = 12000  # cycles for a contained link to come back through the handshake
REQ_HEADER_BIT = 17  # a header bit of a REQ flit
DATI_DATA_BITS = (0, 9)  # one data bit in each of two beats
PEND_DEPTH = 4  # faults waiting per source in the safety unit
HELD = "held"  # a flip that waits for the one before it


def acted(flip):
    return isinstance(flip["cycle"], int)


def beat_flips(env, agent, bits):
    """Flips one data bit in each of consecutive DAT in beats of agent, one flip per beat.

    The bench acts on every waiting DAT in flip at the next beat, so each flip is held back until the
    one before it has acted."""
    flips = [env.core.flip_pin("dati", bit, agent=agent) for bit in bits]
    for flip in flips[1:]:
        flip["cycle"] = HELD
    chains = getattr(env.core, "beat_chains", None)
    if chains is None:
        chains = env.core.beat_chains = []
        drive = env.core._drive

        def chained_drive(cycle):
            result = drive(cycle)
            for chain in chains:
                for before, flip in zip(chain, chain[1:]):
                    if flip["cycle"] == HELD and acted(before):
                        flip["cycle"] = None
                        break
            return result

        env.core._drive = chained_drive
    chains.append(flips)
    return flips


def pick_model(arrivals):
    """Faults leave one per cycle, the lowest-numbered source first, and each source holds four
    waiting faults. arrivals maps a source to the cycles of its faults; returns the number of
    events and of dropped faults."""
    waiting = {source: 0 for source in arrivals}
    events = dropped = 0
    cycle = min(min(cycles) for cycles in arrivals.values())
    last = max(max(cycles) for cycles in arrivals.values())
    while cycle <= last or any(waiting.values()):
        fresh = {source: cycles.count(cycle) for source, cycles in arrivals.items()}
        heads = sorted(source for source in arrivals if waiting[source] or fresh[source])
        for source in arrivals:
            if not fresh[source]:
                continue
            if heads and heads[0] == source and not waiting[source]:
                continue
            if waiting[source] == PEND_DEPTH:
                dropped += 1
            else:
                waiting[source] += 1
        if heads:
            events += 1
            if waiting[heads[0]]:
                waiting[heads[0]] -= 1
        cycle += 1
    return events, dropped


def first_fields(first):
    return {"valid": first >> 31 & 1, "lost": first >> 30 & 1, "index": first >> 8 & 0xFF, "code": first & 0x1F}


def events_of(env, since, codes):
    return [(cycle, code) for cycle, code in env.faults.events if cycle >= since and code in codes]


async def links_back(env, agents, ups_before):
    await env.wait_for(lambda: all(len(env.core.ups[a]) > ups_before[a] and env.ports[a].up for a in agents),
                       LINK_LIMIT, f"agents {list(agents)} back through the handshake")


async def owned_lines(env, agents, base, count=1):
    """Each CPU agent takes count lines unique, so that it can write them back."""
    owned = {a: [base + LINE_BYTES * (3 * (count * a + n)) for n in range(count)] for a in agents}
    for a, lines in owned.items():
        for line in lines:
            assert env.cpu(a).request(OP_RD_UNIQUE, line)
    await env.wait_for(lambda: all(line in env.cpu(a).cache for a, lines in owned.items() for line in lines),
                       3000, "lines owned")
    return owned


# PORT FAULT REPEATS WHILE IT WAITS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def port_fault_repeats_while_waiting(dut):
    """Agent 1 writes back a line whose REQ flit has a bad header parity bit and whose two DAT in
    beats each have a bad data bit. The REQ flit and the first beat arrive together, so the REQ
    header fault wins the port's pick, the data fault waits and the second beat's data fault merges
    into it. Both codes are reported, one event short, with FAULT_FIRST [30]."""
    env = ExtEnv(dut, seed=171, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    owned = await owned_lines(env, [1], 0x70_0000)
    await env.clear_faults()
    ups = [len(ups) for ups in env.core.ups]
    downs = [len(downs) for downs in env.core.downs]
    start = env.cycle
    header = env.core.flip_pin("req", REQ_HEADER_BIT, agent=1)
    data = beat_flips(env, 1, DATI_DATA_BITS)
    env.cpu(1).write_back(owned[1][0])
    await env.wait_for(lambda: all(acted(flip) for flip in [header] + data), 400, "every flip acted")

    # The condition at the pins: two sources of port 1 in one cycle, then the data source again
    assert header["cycle"] == data[0]["cycle"], \
        f"REQ header flip in cycle {header['cycle']}, first data flip in cycle {data[0]['cycle']}"
    assert data[1]["cycle"] == data[0]["cycle"] + 1, \
        f"data flips in cycles {data[0]['cycle']} and {data[1]['cycle']}, not consecutive beats"

    codes = (HFC["REQ_HDR_PAR"], HFC["DATI_DATA_PAR"])
    await env.wait_fault(HFC["REQ_HDR_PAR"], start, limit=200)
    await env.wait_fault(HFC["DATI_DATA_PAR"], start, limit=200)
    await env.cycles(FAULT_LIMIT + 4)
    events = events_of(env, start, codes)
    status = await env.reg("FAULT_STATUS")
    first = await env.reg("FAULT_FIRST")
    dut._log.info("flips in cycles %d, %d, %d; events %s; FAULT_STATUS %#x; FAULT_FIRST %#x",
                  header["cycle"], data[0]["cycle"], data[1]["cycle"], events, status, first)
    for cycle, code in events:
        assert cycle - header["cycle"] <= FAULT_LIMIT, f"code {code} reported {cycle - header['cycle']} cycles late"
    assert sorted(code for _, code in events) == sorted(codes), \
        f"events {events}: one REQ header and one merged DAT in data parity event expected for three faults"
    assert status == sum(1 << code for code in codes), f"FAULT_STATUS {status:#x}"
    assert first_fields(first) == {"valid": 1, "lost": 1, "index": 1, "code": HFC["REQ_HDR_PAR"]}, \
        f"FAULT_FIRST {first:#x}: header fault of agent 1 with events lost expected"
    await links_back(env, [1], ups)
    lost = [len(env.core.downs[a]) - downs[a] for a in range(len(env.ports))]
    assert lost == [0, 1, 0, 0], f"links lost per agent {lost}"
    await env.clear_faults()
    assert await env.reg("FAULT_FIRST") == 0, "FAULT_FIRST not cleared with FAULT_STATUS"
    await env.finish()


# TRANSACTION TABLE FAULT REPEATS WHILE IT WAITS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snoop_tag_fault_repeats_while_waiting(dut):
    """Agents 1 and 2 send a snoop response with an unknown tag in one cycle and agent 2 a second one
    in the next. The table reports agent 1 first, so agent 2's second fault merges into its waiting
    report. Both links are contained, two events for three faults, FAULT_FIRST [30] set."""
    env = ExtEnv(dut, seed=172, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    agents = (1, 2)
    await env.wait_for(lambda: all(env.ports[a].held["srsp"] >= 2 for a in agents), 300, "SRSP credits")
    await env.clear_faults()
    ups = [len(ups) for ups in env.core.ups]
    downs = [len(downs) for downs in env.core.downs]
    start = env.cycle
    sends = [(1, 0x61), (2, 0x62), (2, 0x63)]
    for agent, txn in sends:
        env.core.bypass.append((agent, "srsp"))
        env.ports[agent].send_srsp(Msg(OP_SNP_RSP, txn=txn, addr=0x71_0000 + 0x40 * txn, pending=False))
    await env.wait_for(lambda: all(not env.ports[a].srsp_q for a in agents), 50, "stray snoop responses sent")
    await env.cycles(4)
    sent = {a: [cycle for cycle, agent, channel, _ in env.core.flit_log
                if agent == a and channel == "srsp" and cycle >= start] for a in agents}
    dut._log.info("SRSP flits sent in cycles %s", sent)
    assert len(sent[1]) == 1 and len(sent[2]) == 2, f"SRSP flits {sent}"
    assert sent[1][0] == sent[2][0] and sent[2][1] == sent[2][0] + 1, \
        f"SRSP flits {sent}: agents 1 and 2 together, then agent 2 in the next cycle expected"

    code = HFC["SNP_TAG"]
    await env.wait_fault(code, start, limit=200)
    await env.cycles(FAULT_LIMIT + 4)
    events = events_of(env, start, (code,))
    status = await env.reg("FAULT_STATUS")
    first = await env.reg("FAULT_FIRST")
    dut._log.info("events %s; FAULT_STATUS %#x; FAULT_FIRST %#x", events, status, first)
    assert len(events) == 2, f"events {events}: two SNP_TAG events expected for three faults of two agents"
    for cycle, _ in events:
        assert cycle - sent[1][0] <= FAULT_LIMIT, f"SNP_TAG reported {cycle - sent[1][0]} cycles after the flit"
    assert status == 1 << code, f"FAULT_STATUS {status:#x}"
    assert first_fields(first) == {"valid": 1, "lost": 1, "index": 1, "code": code}, \
        f"FAULT_FIRST {first:#x}: SNP_TAG of agent 1 with events lost expected"
    await links_back(env, agents, ups)
    lost = [len(env.core.downs[a]) - downs[a] for a in range(len(env.ports))]
    assert lost == [0, 1, 1, 0], f"links lost per agent {lost}"
    await env.clear_faults()
    await env.finish()


# READ DATA FOR A LINK THAT GOES DOWN
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_data_meets_offline_agent(dut):
    """Agent 2 streams reads, and AGENT_OFFLINE takes its link down while their data leaves memory,
    at a few offsets. Beats that reach the memory port's out queue after the drop are discarded
    there. No DAT out beat reaches agent 2 while it is down, no fault is logged, and the link comes
    back when the bit clears."""
    env = ExtEnv(dut, seed=173, send_stall=0.0, mem_valid_stall=0.0, mem_ready_stall=0.0)
    await env.start()
    quiet_cpus(env)
    port = env.ports[2]
    cpu = env.cpu(2)
    await env.clear_faults()
    base = 0x72_0000
    for round_number, delay in enumerate((0, 3, 6, 9)):
        ups = len(env.core.ups[2])
        downs = len(env.core.downs[2])
        start = env.cycle
        reads = 0
        for n in range(16):
            if cpu.request(OP_RD_ONCE, base + LINE_BYTES * 3 * (16 * round_number + n)):
                reads += 1
        beats_before = port.counts["dato"]
        await env.wait_for(lambda: any(c >= start for c in env.core.handshakes["r"]), 2000, "read data from memory")
        await env.cycles(delay)
        await env.set_reg("AGENT_OFFLINE", 1 << 2)
        await env.wait_for(lambda: len(env.core.downs[2]) > downs, 2000, "agent 2 link down")
        down_at = env.core.downs[2][-1][0]
        beats_at_down = port.counts["dato"]
        await env.cycles(200)
        r_near = [c for c in env.core.handshakes["r"] if down_at - 2 * FAULT_LIMIT <= c <= down_at]
        dut._log.info("round %d: %d reads, %d DAT out beats before the drop in cycle %d, R beats in the %d cycles "
                      "before it: %d", round_number, reads, beats_at_down - beats_before, down_at, 2 * FAULT_LIMIT,
                      len(r_near))
        # The condition at the pins: read data still leaving memory as the link drops
        assert reads and r_near, f"round {round_number}: no R beat near the drop in cycle {down_at}"
        assert beats_at_down - beats_before < 2 * reads, f"round {round_number}: every beat arrived before the drop"
        assert not port.up, "AGENT_OFFLINE let the link of agent 2 come up again"
        late = port.counts["dato"] - beats_at_down
        assert late == 0, f"round {round_number}: {late} DAT out beats reached agent 2 after its link went down"
        assert await env.reg("FAULT_STATUS") == 0, "a link-down by AGENT_OFFLINE logged a fault"
        await env.set_reg("AGENT_OFFLINE", 0)
        await env.wait_for(lambda: len(env.core.ups[2]) > ups and port.up, LINK_LIMIT, "agent 2 link up again")
    await env.finish()


# ONE SOURCE FILLS ITS SAFETY QUEUE
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def safety_queue_overflows(dut):
    """Every agent writes back lines with a bad data bit in every beat, in the same cycles. The
    lowest port takes the single fault output, so the faults of agents 2 and 3 fill their queues of
    four and the next ones are dropped, as many as the pick model gives. Only DAT in data parity is logged (H10), with FAULT_FIRST [30] set,
    and no link goes down."""
    env = ExtEnv(dut, seed=174, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpus = (1, 2, 3)
    per_agent = 4
    owned = await owned_lines(env, cpus, 0x74_0000, count=per_agent)
    await env.clear_faults()
    downs = [len(downs) for downs in env.core.downs]
    start = env.cycle
    flips = {a: beat_flips(env, a, [DATI_DATA_BITS[n % 2] for n in range(2 * per_agent)]) for a in cpus}
    for a in cpus:
        for line in owned[a]:
            env.cpu(a).write_back(line)
    every = [flip for a in cpus for flip in flips[a]]
    await env.wait_for(lambda: all(acted(flip) for flip in every), 2000, "every flip acted")
    await env.cycles(8 * FAULT_LIMIT)

    # The condition at the pins: agent 3's bad beats meet bad beats of a lower agent in the same cycles
    cycles = {a: sorted(flip["cycle"] for flip in flips[a]) for a in cpus}
    dut._log.info("bad beats per agent in cycles %s", cycles)
    busy = [c for c in cycles[3] if c in cycles[1] or c in cycles[2]]
    assert len(busy) > PEND_DEPTH, \
        f"only {len(busy)} of agent 3's bad beats met a lower agent's, so its queue of {PEND_DEPTH} cannot fill"

    code = HFC["DATI_DATA_PAR"]
    events = events_of(env, start, (code,))
    faults = sum(len(flips[a]) for a in cpus)
    status = await env.reg("FAULT_STATUS")
    first = await env.reg("FAULT_FIRST")
    dut._log.info("%d faults, %d events; FAULT_STATUS %#x; FAULT_FIRST %#x", faults, len(events), status, first)
    expected, dropped = pick_model(cycles)
    assert len(events) == expected and dropped, \
        f"{len(events)} events for {faults} faults, the pick model gives {expected} events and {dropped} drops"
    assert status == 1 << code, f"FAULT_STATUS {status:#x}"
    fields = first_fields(first)
    assert fields["valid"] and fields["lost"] and fields["code"] == code and fields["index"] in cpus, \
        f"FAULT_FIRST {first:#x}: DAT in data parity with events lost expected"
    assert fields["index"] == min(a for a in cpus if cycles[a][0] == min(cycles[b][0] for b in cpus)), \
        f"FAULT_FIRST {first:#x} does not name the lowest agent of the first faulty cycle"
    lost = [len(env.core.downs[a]) - downs[a] for a in range(len(env.ports))]
    assert lost == [0, 0, 0, 0], f"links lost per agent {lost}: DAT in data parity is only logged"
    assert not env.faults.level("fault_fatal_o"), "DAT in data parity raised fault_fatal_o"
    await env.clear_faults()
    await env.finish()
