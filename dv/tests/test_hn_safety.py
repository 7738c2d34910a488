import cocotb

from dv.env.hn_ext import FAULT_LIMIT, HFC, HINJ, REG, ExtEnv, srsp_hold, srsp_release
from dv.env.hn_scenarios import completed, hot_lines, own_line, quiet_cpus
from dv.env.hn_sweep import (
    DAT_DATA_BITS,
    DAT_HEADER_BITS,
    FLIT_PIN_BITS,
    Cursor,
    Handshake,
    Sweep,
    SweepEnv,
    check_sweep,
    dato_data_job,
    interleave,
    point_job,
    spread_over,
    until,
)
from dv.model.hn_flit import (
    FULL_MASK,
    LINE_BYTES,
    OP_GET_OWN,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_SNP_RSP,
    RESP_SLVERR,
    Msg,
)

LIMIT_US = 600
CPUS = (1, 2, 3)
AGENTS = (0, 1, 2, 3)
LINK_LIMIT = 12000  # cycles for a contained link to come back through the handshake

# One bit of every byte, the bit position moving with the byte, and then every parity bit
FLIT_SAMPLE = [8 * byte + byte % 8 for byte in range(32)] + [256 + byte for byte in range(32)]
DATI_DATA_SAMPLE = FLIT_SAMPLE
DATI_HEADER_BITS = list(range(288, 306))
MEM_R_CONTROL_BITS = list(range(0, 11))
MEM_R_DATA_SAMPLE = [11 + 8 * byte + byte % 8 for byte in range(32)] + [267 + byte for byte in range(32)]
MEM_B_BITS = list(range(0, 10))


class Lines:
    """Fresh lines, so that no sweep step meets the state an earlier step left."""

    def __init__(self, base):
        self.next = base

    def take(self):
        line = self.next
        self.next += LINE_BYTES * 3
        return line


def match_faults(env, flips, code, when, limit=FAULT_LIMIT):
    """Each flip's fault event of code, matched in order; returns the latencies or raises with the misses."""
    events = sorted(cycle for cycle, seen in env.faults.events if seen == code)
    used = set()
    latencies, missed = [], []
    for flip in sorted(flips, key=when):
        start = when(flip)
        found = next((cycle for cycle in events if cycle >= start and cycle not in used), None)
        if found is None or found - start > limit:
            missed.append(f"{flip['channel']} bit {flip['bit']} {flip.get('field')} of agent {flip['agent']} "
                          f"(cycle {start}, event {found})")
            continue
        used.add(found)
        latencies.append(found - start)
    assert not missed, f"{len(missed)} flips not reported as code {code} within {limit} cycles: " + "; ".join(missed[:8])
    return latencies


def handshake_after(env, kind, cycle):
    return next(c for c in env.core.handshakes[kind] if c >= cycle)


async def links_back(env, agents, ups_before):
    await env.wait_for(lambda: all(len(env.core.ups[a]) > ups_before[a] and env.ports[a].up for a in agents),
                       LINK_LIMIT, f"agents {list(agents)} back through the handshake")


async def flips_acted(env, flips, limit=600):
    await env.wait_for(lambda: all(flip["cycle"] is not None for flip in flips), limit, "every armed flip acted")


async def contained_round(env, channel, agents, bits, stimulus):
    """Flips one bit on each agent's next transfer, drives it, and waits for each link to come back."""
    ups = [len(ups) for ups in env.core.ups]
    downs = [len(downs) for downs in env.core.downs]
    flips = [env.core.flip_pin(channel, bit, agent=a) for a, bit in zip(agents, bits)]
    await stimulus([flip["agent"] for flip in flips])
    await flips_acted(env, flips)
    await links_back(env, [flip["agent"] for flip in flips], ups)
    for a in AGENTS:
        lost = len(env.core.downs[a]) - downs[a]
        expected = int(any(flip["agent"] == a for flip in flips))
        assert lost == expected, f"agent {a} lost its link {lost} times in a round that flipped {expected} of its bits"
    await env.clear_faults()
    return flips


async def sweep(env, channel, agents, bits, stimulus):
    flips = []
    pending = list(bits)
    while pending:
        chosen = agents[:len(pending)]
        flips += await contained_round(env, channel, chosen, pending[:len(chosen)], stimulus)
        pending = pending[len(chosen):]
    return flips


async def fatal_seen(env):
    await env.wait_for(lambda: env.faults.level("fault_fatal_o"), 40, "fault_fatal_o high")


# PARITY AT THE AGENT PINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def req_parity_sweep(dut):
    """REQ flits with one flipped bit (a bit of every byte and every parity bit) on all four agents."""
    env = ExtEnv(dut, seed=101, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x60_0000)

    async def reads(agents):
        for a in agents:
            if a == 0:
                assert env.bridge.read_once(lines.take()) is not None
            else:
                assert env.cpu(a).request(OP_RD_ONCE, lines.take())

    flips = await sweep(env, "req", list(AGENTS), FLIT_SAMPLE, reads)
    latencies = match_faults(env, flips, HFC["REQ_HDR_PAR"], lambda flip: flip["cycle"])
    dut._log.info("REQ parity: %d flips, fault event after %d to %d cycles", len(flips), min(latencies),
                  max(latencies))
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def srsp_parity_sweep(dut):
    """SRSP flits with one flipped bit on the three CPUs, snooped by the bridge's get-ownership."""
    env = ExtEnv(dut, seed=102, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x62_0000)

    async def snooped(agents):
        chosen = {a: lines.take() for a in agents}
        for a, line in chosen.items():
            assert env.cpu(a).request(OP_RD_SHARED, line)
        await env.wait_for(lambda: all(line in env.cpu(a).cache for a, line in chosen.items()), 2000,
                           "shared copies")
        for line in chosen.values():
            env.bridge.write(line, bytes([0x3C]) * LINE_BYTES, FULL_MASK, domain=1, ordered=False)

    flips = await sweep(env, "srsp", list(CPUS), FLIT_SAMPLE, snooped)
    await env.wait_for(lambda: not env.bridge.trackers and not env.bridge.acks, 3000, "bridge writes")
    latencies = match_faults(env, flips, HFC["SRSP_HDR_PAR"], lambda flip: flip["cycle"])
    dut._log.info("SRSP parity: %d flips, fault event after %d to %d cycles", len(flips), min(latencies),
                  max(latencies))
    await env.finish()


async def write_lines(env, lines, agents):
    """Each agent sends one write-line: a CPU writes back a line it owns, the bridge writes a line."""
    owned = {}
    for a in agents:
        if a != 0:
            owned[a] = lines.take()
            assert env.cpu(a).request(OP_RD_UNIQUE, owned[a])
    await env.wait_for(lambda: all(line in env.cpu(a).cache for a, line in owned.items()), 2000, "owned lines")
    for a in agents:
        if a == 0:
            env.bridge.write(lines.take(), bytes([0x5A]) * LINE_BYTES, FULL_MASK, domain=2, ordered=False)
        else:
            env.cpu(a).write_back(owned[a])


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dati_parity_sweep(dut):
    """DAT in beats with one flipped bit: data and data parity give H10, the header takes the link down."""
    env = ExtEnv(dut, seed=103, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x64_0000)
    flips = []
    pending = list(DATI_DATA_SAMPLE)
    while pending:
        chosen = list(AGENTS)[:len(pending)]
        errors_before = env.model.stats["err_acks"]
        round_flips = [env.core.flip_pin("dati", bit, agent=a) for a, bit in zip(chosen, pending)]
        pending = pending[len(chosen):]
        await write_lines(env, lines, chosen)
        await flips_acted(env, round_flips)
        await env.wait_for(lambda: env.model.stats["err_acks"] - errors_before == len(round_flips), 2000,
                           "an error write-ack for each write-line with a flipped data bit (H10)")
        flips += round_flips
    latencies = match_faults(env, flips, HFC["DATI_DATA_PAR"], lambda flip: flip["cycle"])
    dut._log.info("DAT in data parity: %d flips, fault event after %d to %d cycles", len(flips), min(latencies),
                  max(latencies))
    assert all(not env.ports[a].counts["lost"] for a in AGENTS), "a data parity error took a link down"
    await env.clear_faults()
    header = await sweep(env, "dati", list(AGENTS), DATI_HEADER_BITS, lambda agents: write_lines(env, lines, agents))
    latencies = match_faults(env, header, HFC["DATI_HDR_PAR"], lambda flip: flip["cycle"])
    dut._log.info("DAT in header parity: %d flips, fault event after %d to %d cycles", len(header), min(latencies),
                  max(latencies))
    await env.finish()


# PARITY AT THE MEMORY PINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def mem_r_parity_sweep(dut):
    """R beats with one flipped bit: data and data parity are logged and passed on, control is fatal."""
    env = ExtEnv(dut, seed=104, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x66_0000)
    cpu = env.cpu(2)
    flips = []
    for bit in MEM_R_DATA_SAMPLE:
        flip = env.core.flip_pin("mem_r", bit)
        env.ports[2].bad_dpar_allowed += 1
        line = lines.take()
        count = len(cpu.completed)
        assert cpu.request(OP_RD_ONCE, line)
        await completed(env, cpu, OP_RD_ONCE, line, count)
        assert flip["cycle"] is not None
        assert env.ports[2].bad_dpar_allowed == 0, f"R {flip['field']} flip did not reach DAT out as bad parity"
        flips.append(flip)
    latencies = match_faults(env, flips, HFC["MEM_RDATA_PAR"], lambda f: handshake_after(env, "r", f["cycle"]))
    dut._log.info("R data parity: %d flips, fault event after %d to %d cycles", len(flips), min(latencies),
                  max(latencies))
    assert not env.faults.level("fault_fatal_o"), "R data parity made the home fatal"
    await env.clear_faults()
    control = []
    for bit in MEM_R_CONTROL_BITS:
        flip = env.core.flip_pin("mem_r", bit)
        line = lines.take()
        assert cpu.request(OP_RD_ONCE, line)
        await flips_acted(env, [flip])
        await env.wait_for(lambda: env.faults.first(HFC["MEM_RCTL_PAR"], flip["cycle"]) is not None, 60,
                           f"R control fault for {flip['field']}")
        await fatal_seen(env)
        control.append(flip)
        await env.reset_home()
        await env.wait_links()
    latencies = match_faults(env, control, HFC["MEM_RCTL_PAR"], lambda f: handshake_after(env, "r", f["cycle"]))
    dut._log.info("R control parity: %d flips, fault event after %d to %d cycles", len(control), min(latencies),
                  max(latencies))
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def mem_b_parity_sweep(dut):
    """B responses with one flipped bit: fatal, memory stop, every link down until reset."""
    # The reference model has no memory write errors, so it stays out of this sweep.
    env = ExtEnv(dut, seed=105, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x68_0000)
    cpu = env.cpu(3)
    flips, wrong = [], []
    for bit in MEM_B_BITS:
        line = lines.take()
        await own_line(env, cpu, line)
        cpu.cache[line][2] = True
        flip = env.core.flip_pin("mem_b", bit)
        cpu.write_back(line)
        await flips_acted(env, [flip], limit=400)
        await env.wait_for(lambda: env.faults.first(HFC["MEM_BCTL_PAR"], flip["cycle"]) is not None, 60,
                           f"B control fault for {flip['field']}")
        await env.wait_for(lambda: not any(port.ack_seen for port in env.ports), 200, "every acknowledge low")
        await env.cycles(100)
        status = await env.reg("STATUS")
        if status & 2 != 2:
            wrong.append(f"STATUS {status:#x} after B flip {flip['field']}")
        if any(port.ack_seen for port in env.ports):
            wrong.append(f"a link came back before reset after B flip {flip['field']}")
        flips.append(flip)
        await env.reset_home()
        await env.wait_links()
    latencies = match_faults(env, flips, HFC["MEM_BCTL_PAR"], lambda f: handshake_after(env, "b", f["cycle"]))
    dut._log.info("B control parity: %d flips, fault event after %d to %d cycles", len(flips), min(latencies),
                  max(latencies))
    assert not wrong, "; ".join(wrong)
    await env.finish()


# INJECTION POINTS OF INJ_CTRL
async def arm_and_wait(env, point, bit, agent, stimulus, code, contained=(), limit=600):
    """Arms INJ_CTRL, drives the traffic that passes the point and waits for the fault code."""
    ups = [len(ups) for ups in env.core.ups]
    armed = await env.arm(point, bit, agent)
    await stimulus()
    await env.wait_for(lambda: env.faults.first(code, armed) is not None, limit, f"code {code} from point {point}")
    seen = env.faults.first(code, armed) - armed
    control = await env.reg("INJ_CTRL")
    assert not control >> 31, f"INJ_CTRL still armed ({control:#x}) after point {point} acted"
    if contained:
        await links_back(env, contained, ups)
    await env.clear_faults()
    return seen


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def injection_points_links(dut):
    """INJ_CTRL points 0 to 5 and 8, 9: the flip acts once on the named agent's traffic and is reported."""
    env = ExtEnv(dut, seed=106, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x6A_0000)
    cpu1, cpu2, cpu3 = env.cpu(1), env.cpu(2), env.cpu(3)
    got = {}

    async def read(cpu, op=OP_RD_ONCE):
        line = lines.take()
        count = len(cpu.completed)
        assert cpu.request(op, line)
        return line, count

    got["REQ"] = await arm_and_wait(env, HINJ["REQ"], 3, 2, lambda: read(cpu2), HFC["REQ_HDR_PAR"], contained=[2])
    got["DATI data"] = await arm_and_wait(env, HINJ["DATI"], 77, 0, lambda: write_lines(env, lines, [0]),
                                          HFC["DATI_DATA_PAR"])
    await env.wait_for(lambda: not env.bridge.acks, 1000, "bridge write-ack")
    assert env.bridge.ack_log[-1][4], "a write-line whose beat was flipped at point 1 was acknowledged OK (H10)"
    got["DATI header"] = await arm_and_wait(env, HINJ["DATI"], 288 + 2, 1, lambda: write_lines(env, lines, [1]),
                                            HFC["DATI_HDR_PAR"], contained=[1])

    async def snoop_cpu3():
        line = lines.take()
        count = len(cpu3.completed)
        assert cpu3.request(OP_RD_SHARED, line)
        await completed(env, cpu3, OP_RD_SHARED, line, count)
        env.bridge.write(line, bytes(LINE_BYTES), FULL_MASK, domain=1, ordered=False)

    got["SRSP"] = await arm_and_wait(env, HINJ["SRSP"], 200, 3, snoop_cpu3, HFC["SRSP_HDR_PAR"], contained=[3])
    env.core.allow(3, "SNP", 2)
    got["SNP"] = await arm_and_wait(env, HINJ["SNP"], 200, 3, snoop_cpu3, HFC["EGR_PAR"], contained=[3])

    async def grant_to_cpu1():
        assert cpu1.request(OP_GET_OWN, lines.take(), new_data=bytes(LINE_BYTES))

    env.core.allow(1, "RSP", 2)
    got["RSP"] = await arm_and_wait(env, HINJ["RSP"], 200, 1, grant_to_cpu1, HFC["EGR_PAR"], contained=[1])
    env.core.allow(2, "DAT out", 2)
    got["DATO header"] = await arm_and_wait(env, HINJ["DATO"], 288 + 15, 2, lambda: read(cpu2), HFC["EGR_PAR"],
                                            contained=[2])
    # DAT out data, unchecked in the home
    env.ports[2].bad_dpar_allowed += 1
    await env.arm(HINJ["DATO"], 9, 2)
    line, count = await read(cpu2)
    await completed(env, cpu2, OP_RD_ONCE, line, count)
    assert env.ports[2].bad_dpar_allowed == 0, "a DAT out data flip did not reach the agent"
    # W and AX, seen by the memory
    for point, bit, text in ((HINJ["MEM_W"], 289 + 3, "W data parity"), (HINJ["MEM_AX"], 80, "address parity")):
        entry = env.core.allow("memory", text, 1)
        await env.arm(point, bit, 0)
        await write_lines(env, lines, [0])
        await env.wait_for(lambda: entry[2] == 0, 600, f"the memory seeing the flip of point {point}")
        control = await env.reg("INJ_CTRL")
        assert not control >> 31, f"INJ_CTRL still armed after point {point}"
    # Arms that never act
    for point, agent in ((14, 0), (15, 0), (HINJ["REQ"], 5)):
        await env.arm(point, 1, agent)
        line, count = await read(cpu1)
        await completed(env, cpu1, OP_RD_ONCE, line, count)
        control = await env.reg("INJ_CTRL")
        assert control >> 31, f"an arm of point {point} for agent {agent} acted or was dropped ({control:#x})"
    dut._log.info("fault event cycles after the arm: %s", got)
    codes = env.faults.codes()
    dut._log.info("fault codes seen: %s", codes)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def injection_points_memory_and_rams(dut):
    """INJ_CTRL points 6, 7 and 10 to 13: fault code and index, and the home reset after each fatal one."""
    env = ExtEnv(dut, seed=107, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    lines = Lines(0x6C_0000)
    cpu = env.cpu(1)
    results = {}

    async def read():
        line = lines.take()
        assert cpu.request(OP_RD_SHARED, line)

    async def write():
        await write_lines(env, lines, [1])

    cases = (("MEM_R data", HINJ["MEM_R"], 11 + 40, read, HFC["MEM_RDATA_PAR"], False),
             ("MEM_R control", HINJ["MEM_R"], 6, read, HFC["MEM_RCTL_PAR"], True),
             ("MEM_B", HINJ["MEM_B"], 1, write, HFC["MEM_BCTL_PAR"], True),
             ("SF", HINJ["SF"], 5, read, HFC["SF_PAR"], True),
             ("DBUF", HINJ["DBUF"], 7, write, HFC["BUF_PAR"], True),
             ("WBUF", HINJ["WBUF"], 7, write, HFC["BUF_PAR"], True),
             ("RBUF", HINJ["RBUF"], 7, read, HFC["BUF_PAR"], True))
    for name, point, bit, stimulus, code, fatal in cases:
        if name == "MEM_R data":
            env.ports[1].bad_dpar_allowed += 1
        if name in ("DBUF", "WBUF"):
            # The flipped row goes on to the memory with its bad parity.
            env.core.allow("memory", "W data parity", 1)
        if name == "RBUF":
            env.core.allow(1, "DAT out data", 2)
        armed = await env.arm(point, bit, 1)
        await stimulus()
        await env.wait_for(lambda: env.faults.first(code, armed) is not None, 600, f"code {code} from {name}")
        await env.cycles(4)
        first = await env.reg("FAULT_FIRST")
        results[name] = (env.faults.first(code, armed) - armed, f"{first:#010x}")
        assert first >> 31 and first & 0x1F == code, f"FAULT_FIRST {first:#x} after {name}, code {code} expected"
        if name == "DBUF":
            assert first >> 8 & 0xFF == 1, f"FAULT_FIRST index {first >> 8 & 0xFF} for the DAT in buffer of agent 1"
        if name == "WBUF":
            assert first >> 8 & 0xFF >= 32, f"FAULT_FIRST index {first >> 8 & 0xFF} for a write buffer row"
        if name == "RBUF":
            assert first >> 8 & 0xFF < 32, f"FAULT_FIRST index {first >> 8 & 0xFF} for a read buffer row"
        assert env.faults.level("fault_fatal_o") == int(fatal), f"fault_fatal_o after {name}"
        if fatal:
            await env.reset_home()
            await env.wait_links()
        else:
            await env.wait_for(lambda: not cpu.outstanding, 600, "read with a flipped R data bit")
            await env.clear_faults()
    dut._log.info("cycles from the arm to the fault event, and FAULT_FIRST: %s", results)
    await env.finish()


# PER-AGENT CONTAINMENT UNDER TRAFFIC
async def containment(dut, seed, cause):
    """Agent 2 is contained while the others run random traffic; it comes back and is served again."""
    lines = hot_lines(6, base=0x70_0000)
    env = ExtEnv(dut, seed=seed, lines=lines, cpu_rate=0.25)
    await env.start()
    env.bridge.lines, env.bridge.rate = list(lines), 0.15
    await env.cycles(600)
    cpu2 = env.cpu(2)
    cpu2.rate = 0.0
    await env.wait_for(cpu2.idle, 3000, "agent 2 idle")
    lost = [port.counts["lost"] for port in env.ports]
    ups = [len(ups) for ups in env.core.ups]
    start = env.cycle
    code, when, *earliest = await cause(env)
    seen = await env.wait_fault(code, start, limit=3000)
    assert seen - when <= FAULT_LIMIT, f"code {code} reported {seen - when} cycles after its cause"
    assert not earliest or seen >= earliest[0], f"code {code} reported at {seen}, before {earliest[0]}"
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | 2 << 8 | code, f"FAULT_FIRST {first:#x}, code {code} of agent 2"
    assert env.faults.level("fault_fatal_o"), "a containment fault is fatal"
    await links_back(env, [2], ups)
    srsp_release(env.core, 2)
    await env.set_reg("TICK_DIV", 0x100)
    await env.set_reg("SNP_TIMEOUT", 0x40)
    others = [env.ports[a].counts["lost"] - lost[a] for a in (0, 1, 3)]
    assert others == [0, 0, 0], f"other agents lost their links {others} times"
    line = hot_lines(1, base=0x71_0000)[0]
    count = len(cpu2.completed)
    assert cpu2.request(OP_RD_SHARED, line)
    await completed(env, cpu2, OP_RD_SHARED, line, count)
    cpu2.rate = 0.25
    await env.cycles(800)
    await env.clear_faults()
    stats = await env.finish()
    return seen - when, stats


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def contain_header_parity(dut):
    """A REQ flit of agent 2 with a parity error takes only agent 2's link down."""
    async def cause(env):
        flip = env.core.flip_pin("req", 17, agent=2)
        assert env.cpu(2).request(OP_RD_ONCE, hot_lines(1, base=0x72_0000)[0])
        await flips_acted(env, [flip])
        return HFC["REQ_HDR_PAR"], flip["cycle"]

    latency, _ = await containment(dut, 111, cause)
    dut._log.info("header parity reported after %d cycles", latency)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def contain_beat_without_credit(dut):
    """Agent 2 sends a DAT in beat past its 32 credits: only agent 2's link goes down."""
    async def cause(env):
        port = env.ports[2]
        for number in range(16):
            port.send_beats(200 + number, bytes([number]) * LINE_BYTES)
        await env.wait_for(lambda: not port.dati_q, 400, "32 unpaired beats sent")
        await env.cycles(30)
        assert port.held["dati"] == 0, f"the home returned {port.held['dati']} DAT in credits for unpaired beats"
        port.send_beats(250, bytes(LINE_BYTES))
        port.held["dati"] += 1
        since = env.cycle
        await env.wait_for(lambda: len(port.dati_q) < 2, 50, "the beat without a credit")
        beats = [cycle for cycle, a, channel, _ in env.core.flit_log if a == 2 and channel == "dati" and
                 cycle > since]
        return HFC["NO_CREDIT"], beats[0]

    latency, _ = await containment(dut, 112, cause)
    dut._log.info("beat without a credit reported after %d cycles", latency)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def contain_unknown_snoop_tag(dut):
    """Agent 2 answers a snoop it was never sent: only agent 2's link goes down."""
    async def cause(env):
        env.core.bypass.append((2, "srsp"))
        since = env.cycle
        env.ports[2].send_srsp(Msg(OP_SNP_RSP, txn=0x77, addr=0x73_0000, pending=False))
        await env.wait_for(lambda: not env.ports[2].srsp_q, 50, "the stray snoop response")
        found = [cycle for cycle, a, channel, _ in env.core.flit_log if a == 2 and channel == "srsp" and
                 cycle > since]
        return HFC["SNP_TAG"], found[0]

    latency, _ = await containment(dut, 113, cause)
    dut._log.info("unknown snoop tag reported after %d cycles", latency)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def contain_snoop_timeout(dut):
    """Agent 2 never answers a snoop: after SNP_TIMEOUT ticks only agent 2's link goes down."""
    ticks, divider = 4, 8

    async def cause(env):
        await env.set_reg("TICK_DIV", divider)
        await env.set_reg("SNP_TIMEOUT", ticks)
        await env.cycles(300)
        line = hot_lines(1, base=0x74_0000)[0]
        cpu2 = env.cpu(2)
        count = len(cpu2.completed)
        assert cpu2.request(OP_RD_SHARED, line)
        await completed(env, cpu2, OP_RD_SHARED, line, count)
        srsp_hold(env.core, 2)
        since = env.cycle
        assert env.cpu(3).request(OP_GET_OWN, line, new_data=bytes(LINE_BYTES))
        await env.wait_for(lambda: env.core.snoops_of(line, since), 200, "snoop to agent 2")
        snooped = env.core.snoops_of(line, since)[0][0]
        return HFC["SNP_TIMEOUT"], snooped + (ticks + 1) * divider, snooped + (ticks - 1) * divider

    latency, _ = await containment(dut, 114, cause)
    dut._log.info("snoop timeout reported %d cycles after SNP_TIMEOUT + 1 ticks", latency)


# MEMORY READ ERRORS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_read_errors(dut):
    """RRESP errors give data with err and are logged; bad R data parity gives data with its parity."""
    env = ExtEnv(dut, seed=116, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu = env.cpu(1)
    lines = Lines(0x78_0000)
    for op in (OP_RD_ONCE, OP_RD_SHARED):
        line = lines.take()
        env.memory.fail_read(RESP_SLVERR, line)
        since = env.cycle
        count = len(cpu.completed)
        assert cpu.request(op, line)
        await completed(env, cpu, op, line, count)
        beats = [what for _, _, what in env.core.flits("dato", agent=1, since=since)]
        assert [err for _, _, err in beats] == [True, True], f"beats {beats} for an RRESP SLVERR read"
        r_beat = handshake_after(env, "r", since)
        seen = await env.wait_fault(HFC["MEM_RRESP"], since)
        assert seen - r_beat <= FAULT_LIMIT, f"RRESP error reported {seen - r_beat} cycles after the R beat"
        first = await env.reg("FAULT_FIRST")
        assert first >> 31 and first & 0x1F == HFC["MEM_RRESP"], f"FAULT_FIRST {first:#x}"
        assert not env.faults.level("fault_fatal_o"), "an RRESP error is only logged"
        await env.clear_faults()
    line = lines.take()
    env.ports[1].bad_dpar_allowed += 1
    env.memory.flip_rdata_parity()
    since = env.cycle
    count = len(cpu.completed)
    assert cpu.request(OP_RD_ONCE, line)
    await completed(env, cpu, OP_RD_ONCE, line, count)
    assert env.ports[1].bad_dpar_allowed == 0, "the bad R data parity did not reach DAT out"
    seen = await env.wait_fault(HFC["MEM_RDATA_PAR"], since)
    assert seen - handshake_after(env, "r", since) <= FAULT_LIMIT + 1
    await env.clear_faults()
    await env.finish()


# FAULT LOG AND OUTPUTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fault_log_and_outputs(dut):
    """FAULT_STATUS, FAULT_FIRST, FAULT_IRQ_EN and FAULT_PROMOTE, and the timing of the fault outputs."""
    env = ExtEnv(dut, seed=115)
    await env.start()
    quiet_cpus(env)
    bridge = env.bridge
    lines = Lines(0x76_0000)
    await env.set_reg("FAULT_IRQ_EN", 0)

    async def stale():
        since = env.cycle
        bridge.send_raw_release(lines.take())
        return await env.wait_fault(HFC["STALE"], since)

    seen = await stale()
    status, first = await env.reg("FAULT_STATUS"), await env.reg("FAULT_FIRST")
    assert status == 1 << HFC["STALE"], f"FAULT_STATUS {status:#x} after a stale release"
    assert first == 0x8000_0000 | HFC["STALE"], f"FAULT_FIRST {first:#x} after a stale release of agent 0"
    assert not env.faults.level("fault_irq_o") and not env.faults.level("fault_fatal_o"), \
        "fault_irq_o or fault_fatal_o high for a logged fault with FAULT_IRQ_EN zero"
    # Second fault
    since = env.cycle
    lock = env.client(3).lock(0x10_0000)
    await env.wait_fault(HFC["RANGE"], since)
    assert (await env.reg("FAULT_FIRST")) == first, "FAULT_FIRST changed at a second fault"
    status = await env.reg("FAULT_STATUS")
    assert status == 1 << HFC["STALE"] | 1 << HFC["RANGE"], f"FAULT_STATUS {status:#x}"
    # Strobes: byte lane 2 holds both bits, so a write without lane 2 clears nothing.
    await env.write(REG["FAULT_STATUS"], 0xFFFF_FFFF, strb=0b1011)
    assert (await env.reg("FAULT_STATUS")) == status, "a write without lane 2 cleared a status bit"
    await env.write(REG["FAULT_STATUS"], 1 << HFC["STALE"])
    assert (await env.reg("FAULT_STATUS")) == 1 << HFC["RANGE"], "W1C of the stale bit"
    assert (await env.reg("FAULT_FIRST")) == first, "FAULT_FIRST cleared while a status bit is still set"
    await env.write(REG["FAULT_STATUS"], 1 << HFC["RANGE"])
    assert (await env.reg("FAULT_STATUS")) == 0
    assert (await env.reg("FAULT_FIRST")) == 0, "FAULT_FIRST not cleared with FAULT_STATUS all zero"
    # Interrupt enable
    seen = await stale()
    assert not env.faults.level("fault_irq_o")
    record = await env.write(REG["FAULT_IRQ_EN"], 1 << HFC["STALE"])
    await env.wait_for(lambda: env.faults.level("fault_irq_o"), 10, "fault_irq_o after FAULT_IRQ_EN")
    rise = env.faults.levels["fault_irq_o"][-1][0]
    assert rise - record["cycle"] == 2, f"fault_irq_o rose {rise - record['cycle']} cycles after the access phase"
    # Promote
    record = await env.write(REG["FAULT_PROMOTE"], 1 << HFC["STALE"])
    await env.wait_for(lambda: env.faults.level("fault_fatal_o"), 10, "fault_fatal_o after FAULT_PROMOTE")
    rise = env.faults.levels["fault_fatal_o"][-1][0]
    assert rise - record["cycle"] == 2, f"fault_fatal_o rose {rise - record['cycle']} cycles after the access phase"
    record = await env.write(REG["FAULT_STATUS"], 0xFFFF_FFFF)
    await env.wait_for(lambda: not env.faults.level("fault_fatal_o") and not env.faults.level("fault_irq_o"), 10,
                       "fault outputs low after the clear")
    # Outputs in the event's cycle
    since = env.cycle
    seen = await stale()
    irq = [cycle for cycle, value in env.faults.levels["fault_irq_o"] if cycle >= since and value]
    fatal = [cycle for cycle, value in env.faults.levels["fault_fatal_o"] if cycle >= since and value]
    assert irq == [seen] and fatal == [seen], f"event at {seen}, fault_irq_o rose at {irq}, fault_fatal_o at {fatal}"
    await env.set_reg("FAULT_PROMOTE", 0)
    await env.clear_faults()
    await env.set_reg("FAULT_IRQ_EN", 0xFFFF_FFFF)
    await env.wait_for(lambda: lock["grant"] is not None, 100, "error lock-grant")
    await env.finish()


# EVERY BIT OF THE INJECTION POINTS AT THE AGENT PINS
def point_jobs():
    """Each bit of points 0, 1, 2, 4 and 5 on one agent, the agent moving with the bit.

    Point 3 (SNP) runs with the pin sweep in test_hn_sweep, which has room for it on two agents.
    """
    link = {a: [] for a in AGENTS}
    logged = {a: [] for a in AGENTS}
    plan = (("REQ", "req", range(FLIT_PIN_BITS), "REQ_HDR_PAR", "REQ point"),
            ("SRSP", "srsp", range(FLIT_PIN_BITS), "SRSP_HDR_PAR", "SRSP point"),
            ("RSP", "rsp", range(FLIT_PIN_BITS), "EGR_PAR", "RSP point"),
            ("DATI", "dati", DAT_HEADER_BITS, "DATI_HDR_PAR", "DATI header point"),
            ("DATO", "dato", DAT_HEADER_BITS, "EGR_PAR", "DATO header point"))
    for point, channel, bits, code, label in plan:
        for agent, share in spread_over(list(bits), list(AGENTS)).items():
            link[agent].append([point_job(HINJ[point], channel, bit, HFC[code], True, label) for bit in share])
    for agent, share in spread_over(list(DAT_DATA_BITS), list(AGENTS)).items():
        logged[agent].append([point_job(HINJ["DATI"], "dati", bit, HFC["DATI_DATA_PAR"], False, "DATI data point")
                              for bit in share])
        logged[agent].append([dato_data_job(HINJ["DATO"], bit) for bit in share])
    return {a: interleave(interleave(*link[a]), interleave(*logged[a])) for a in AGENTS}


@cocotb.test(timeout_time=LIMIT_US * 4, timeout_unit="us")
async def injection_points_every_bit_links(dut):
    """Every bit of INJ_CTRL points 0, 1, 2, 4 and 5, each on one agent, the links coming back on their own."""
    env = SweepEnv(dut, seed=131, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x180_0000)
    jobs = point_jobs()
    workers = [cocotb.start_soon(sweep.worker(agent, jobs[agent])) for agent in AGENTS]
    for worker in workers:
        await worker
    check_sweep(dut, env, sweep)
    await env.finish()


ROW_LIMIT = 512  # INJ_CTRL.bit is nine bits wide
ROW_END_PROBES = 8  # silent bits past the last reported one that mark the row's end


@cocotb.test(timeout_time=LIMIT_US * 4, timeout_unit="us")
async def injection_points_every_bit_rams(dut):
    """Every bit of the snoop filter and buffer rows (points 10 to 13), up to the end of each row.

    The specification gives no row widths, so each row is swept from bit 0 until eight bits in a row
    report nothing, and a reported bit past a silent one is a failure. The row read is not seen at the
    pins, so each report is timed from the nearest transfer that is: the REQ flit before a filter read,
    the last DAT in beat before a DAT in buffer read, the last R beat before a read buffer read, and the
    first W beat after a write buffer read. That last figure is a lower bound, so the 16-cycle limit is
    not decided for the write buffer.
    """
    env = SweepEnv(dut, seed=132, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x1A0_0000)
    cpu = env.cpu(1)
    core = env.core
    widths, resets = {}, {}
    held = {}

    def arid_of(cycle):
        return next(arid for at, arid in core.r_beats if at == cycle)

    async def read():
        held["line"] = sweep.read(1)

    async def owned():
        held["line"] = await sweep.owned_copy(1)

    async def write():
        sweep.write_line(1, held["line"])

    async def nothing():
        return None

    def first_w(cycle):
        return next((at for at in core.w_beats if at >= cycle), None)

    # The row of a flipped DAT in buffer read goes on to the write buffer, whose read reports it again.
    rows = (("SF", nothing, read, lambda: Cursor(core.flit_log, lambda e: e[1] == 1 and e[2] == "req"),
             HFC["SF_PAR"], lambda cycle: held["line"] >> 6 & 0xFF, None),
            ("DBUF", owned, write, lambda: Cursor(core.flit_log, lambda e: e[1] == 1 and e[2] == "dati", 2),
             HFC["BUF_PAR"], 1, first_w),
            ("WBUF", owned, write, lambda: Handshake(core.w_beats), HFC["BUF_PAR"], None, None),
            ("RBUF", nothing, read, lambda: Handshake(core.handshakes["r"], 2), HFC["BUF_PAR"], arid_of, None))
    for name, prepare, fire, anchor, code, index, follower in rows:
        silent = []
        bit = 0
        while bit < ROW_LIMIT and len(silent) < ROW_END_PROBES:
            await sweep.ready(1)
            await prepare()
            allowed = [core.allow("memory", "memory write", 2), core.allow(1, "DAT out data", 2)]

            async def arm(point=HINJ[name], bit=bit, anchor=anchor):
                await env.arm(point, bit, 1)
                await env.cycles(3)
                return anchor()

            seen = await sweep.flip(f"{name} point", None, bit, code, index, arm, fire, fatal=True,
                                    probe=bool(silent) or bit > 0, follower=follower)
            if seen is None:
                silent.append(bit)
            elif silent:
                sweep.fail(f"{name} point: bits {silent} reported nothing, but bit {bit} past them was reported")
                silent = []
            if not await until(env, lambda: cpu.idle() and core.memory.idle(), 2000):
                resets[name] = resets.get(name, 0) + 1
                await env.reset_home()
                await env.wait_links()
            for entry in allowed:
                entry[2] = 0
            core.allowed_seen.clear()
            bit += 1
        widths[name] = silent[0] if silent else ROW_LIMIT
    dut._log.info("rows swept up to (first silent bit): %s; home resets after a stuck request: %s", widths, resets)
    wbuf = sweep.indices.get("WBUF point", set())
    if any(seen < 32 for seen in wbuf):
        sweep.fail(f"WBUF point: FAULT_FIRST indices {sorted(wbuf)} include read buffer rows")
    check_sweep(dut, env, sweep, links=False)
    await env.finish()
