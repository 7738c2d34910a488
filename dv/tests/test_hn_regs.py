import pathlib
import re

import cocotb

from dv.env.hn_ext import HFC, REG, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import completed, hot_lines, quiet_cpus, set_mates
from dv.model.hn_flit import LINE_BYTES, NUM_WAYS, OP_GET_OWN, OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE

LIMIT_US = 300
AGENTS = 4
ROOT = pathlib.Path(__file__).resolve().parents[2]
MAP_DOC = ROOT / "doc" / "hn_registers.rst"
HEADER = ROOT / "sw" / "include" / "ckb_hn_regs.h"

RESET = {
    "ID": 0xCB20_0401, "STATUS": 0, "LINK_STATUS": 0, "AGENT_OFFLINE": 0, "RANGE_BASE": 0,
    "RANGE_LIMIT": 0x0FFF_FFFF, "LOCK_BASE": 0x0FFF_FFFF, "LOCK_LIMIT": 0, "SNP_TIMEOUT": 0x40, "MEM_TIMEOUT": 0x40,
    "TICK_DIV": 0x100, "FAULT_STATUS": 0, "FAULT_PROMOTE": 0, "FAULT_IRQ_EN": 0xFFFF_FFFF, "FAULT_FIRST": 0,
    "INJ_CTRL": 0, "STALE_COUNT": 0, "EVICT_COUNT": 0, "REFUSE_COUNT": 0, "LOCK_GRANT_COUNT": 0, "LOCK_ERR_COUNT": 0,
}
TRK_CAP_RESET = 0x20
WR_CAP_BASE = 0x140
WR_CAP_RESET = 0x20
READ_ONLY = ("ID", "STATUS", "LINK_STATUS", "FAULT_FIRST")
# Writable bits of each RW register with four agents
RW_MASK = {"RANGE_BASE": 0x0FFF_FFFF, "RANGE_LIMIT": 0x0FFF_FFFF, "LOCK_BASE": 0x0FFF_FFFF,
           "LOCK_LIMIT": 0x0FFF_FFFF, "SNP_TIMEOUT": 0xFF, "MEM_TIMEOUT": 0xFF, "TICK_DIV": 0xFFFF,
           "FAULT_IRQ_EN": 0xFFFF_FFFF}
COUNTERS = ("STALE_COUNT", "EVICT_COUNT", "REFUSE_COUNT", "LOCK_GRANT_COUNT", "LOCK_ERR_COUNT")


def unmapped_offsets():
    gaps = [0x02C, 0x044, 0x048, 0x04C] + list(range(0x064, 0x100, 4))
    beyond = list(range(TRK_CAP_BASE + 4 * AGENTS, TRK_CAP_BASE + 4 * 16, 4))
    beyond += list(range(WR_CAP_BASE + 4 * AGENTS, WR_CAP_BASE + 4 * 16, 4)) + [0x180, 0x200, 0x800, 0xFFC]
    unaligned = [0x001, 0x002, 0x003, 0x011, 0x03E, 0x101, 0x142]
    return gaps + beyond + unaligned


# SPECIFICATION TABLES
def list_tables(text):
    """Rows of every list-table in an reStructuredText file, as lists of cell strings."""
    tables, rows = [], None
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        match = re.match(r"^   (\*| ) - ?(.*)$", line)
        if match:
            if match.group(1) == "*":
                rows.append([])
            rows[-1].append(match.group(2).strip())
            continue
        if line.startswith("       ") and rows and rows[-1]:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() and not line.startswith("   :"):
            rows = None
    return tables


def spec_map():
    for table in list_tables(MAP_DOC.read_text()):
        if table and table[0][:3] == ["Offset", "Name", "Access"]:
            found = {}
            for offset, name, access, reset, *_ in table[1:]:
                found[name.strip("`")] = (offset, access, reset)
            return found
    raise AssertionError("no register map table in the specification")


def spec_fault_codes():
    for table in list_tables(MAP_DOC.read_text()):
        if table and table[0][:2] == ["Code", "Name"]:
            return {row[1].strip("`"): (int(row[0]), row[3]) for row in table[1:]}
    raise AssertionError("no fault code table in the specification")


def header_defines():
    found = {}
    for match in re.finditer(r"#define\s+(CKB_HN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", HEADER.read_text()):
        found[match.group(1)] = int(match.group(2), 0)
    return found


def header_sets():
    """The header's code sets, as the fault codes that each names."""
    text = HEADER.read_text().replace("\\\n", " ")
    codes = {name[len("CKB_HN_FC_"):]: value for name, value in header_defines().items()
             if name.startswith("CKB_HN_FC_")}
    sets = {}
    for name, body in re.findall(r"^#define\s+(CKB_HN_\w+)\s+(.*CKB_HN_FAULT_BIT.*)$", text, re.M):
        found = {codes[code] for code in re.findall(r"CKB_HN_FAULT_BIT\(CKB_HN_FC_(\w+)\)", body)}
        for other in re.findall(r"\b(CKB_HN_\w+_CODES)\b", body):
            found |= sets.get(other, set())
        sets[name] = found
    return sets


# RESET VALUES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_values(dut):
    """Every register reads its reset value right after reset, and STATUS and LINK_STATUS after the walk."""
    env = ExtEnv(dut, seed=91)
    await env.start(wait_links=False)
    wrong = []
    for name, value in RESET.items():
        got = await env.reg(name)
        if got != value:
            wrong.append(f"{name} {got:#010x}, reset {value:#010x}")
    for agent in range(AGENTS):
        got = await env.read(TRK_CAP_BASE + 4 * agent)
        if got != TRK_CAP_RESET:
            wrong.append(f"TRK_CAP of agent {agent} {got:#x}, reset {TRK_CAP_RESET:#x}")
        got = await env.read(WR_CAP_BASE + 4 * agent)
        if got != WR_CAP_RESET:
            wrong.append(f"WR_CAP of agent {agent} {got:#x}, reset {WR_CAP_RESET:#x}")
    assert env.cycle < 200, "reset values read too late to come before the reset walk's end"
    assert not wrong, "reset values: " + "; ".join(wrong)
    await env.wait_links()
    status, links = await env.reg("STATUS"), await env.reg("LINK_STATUS")
    assert status == 1, f"STATUS {status:#x} after the reset walk, expected 0x1"
    assert links == 0xF, f"LINK_STATUS {links:#x} with every link up, expected 0xF"
    await env.finish()


# ACCESS TYPES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def read_write_and_strobes(dut):
    """RW registers keep their fields and honour byte strobes; reserved bits read as zero."""
    env = ExtEnv(dut, seed=92)
    await env.start()
    quiet_cpus(env)
    wrong = []
    for name, mask in RW_MASK.items():
        for value in (0xFFFF_FFFF, 0xA5A5_5A5A, 0):
            await env.set_reg(name, value)
            got = await env.reg(name)
            if got != value & mask:
                wrong.append(f"{name} wrote {value:#010x} read {got:#010x}, expected {value & mask:#010x}")
        await env.set_reg(name, RESET[name])
    await env.set_reg("FAULT_PROMOTE", 0x000F_FFFE)
    got = await env.reg("FAULT_PROMOTE")
    if got != 0x000F_FFFE:
        wrong.append(f"FAULT_PROMOTE wrote 0x000ffffe read {got:#010x}")
    await env.set_reg("FAULT_PROMOTE", 0)
    # Byte strobes
    await env.write(REG["RANGE_BASE"], 0x0ABC_DEF1, strb=0b0101)
    got = await env.reg("RANGE_BASE")
    if got != 0x00BC_00F1:
        wrong.append(f"RANGE_BASE after a write with strobes 0101: {got:#010x}, expected 0x00bc00f1")
    await env.write(REG["RANGE_BASE"], 0x0FFF_FFFF, strb=0b1000)
    got = await env.reg("RANGE_BASE")
    if got != 0x0FBC_00F1:
        wrong.append(f"RANGE_BASE after a write of lane 3: {got:#010x}, expected 0x0fbc00f1")
    await env.set_reg("RANGE_BASE", 0)
    # TRK_CAP held at 32
    for value, expected in ((5, 5), (32, 32), (33, 32), (0x3F, 32), (0xFFFF_FFFF, 32), (TRK_CAP_RESET, 32)):
        await env.write(TRK_CAP_BASE + 4 * 3, value)
        got = await env.read(TRK_CAP_BASE + 4 * 3)
        if got != expected:
            wrong.append(f"TRK_CAP of agent 3 wrote {value:#x} read {got:#x}, expected {expected:#x}")
    # WR_CAP held at 32, and apart from TRK_CAP
    await env.write(TRK_CAP_BASE + 4 * 2, 7)
    for value, expected in ((5, 5), (0, 0), (32, 32), (33, 32), (0x3F, 32), (0xFFFF_FFFF, 32), (0x21, 32),
                            (WR_CAP_RESET, 32)):
        await env.write(WR_CAP_BASE + 4 * 2, value)
        got = await env.read(WR_CAP_BASE + 4 * 2)
        if got != expected:
            wrong.append(f"WR_CAP of agent 2 wrote {value:#x} read {got:#x}, expected {expected:#x}")
    await env.write(WR_CAP_BASE + 4 * 1, 3)
    caps = [await env.read(WR_CAP_BASE + 4 * agent) for agent in range(AGENTS)]
    if caps != [WR_CAP_RESET, 3, WR_CAP_RESET, WR_CAP_RESET]:
        wrong.append(f"WR_CAP of the four agents after writes to agents 1 and 2: {caps}")
    got = await env.read(TRK_CAP_BASE + 4 * 2)
    if got != 7:
        wrong.append(f"TRK_CAP of agent 2 {got:#x} after WR_CAP writes, expected 0x7")
    await env.write(WR_CAP_BASE + 4 * 1, WR_CAP_RESET)
    await env.write(TRK_CAP_BASE + 4 * 2, TRK_CAP_RESET)
    # INJ_CTRL without an arm
    await env.write(REG["INJ_CTRL"], 0x0F01_FF0F)
    got = await env.reg("INJ_CTRL")
    if got != 0x0F01_FF0F:
        wrong.append(f"INJ_CTRL wrote 0x0f01ff0f read {got:#010x}")
    # pprot ignored
    record = await env.access(REG["TICK_DIV"], 0x55, write=True, prot=0b111)
    got = await env.reg("TICK_DIV")
    if record["slverr"] or got != 0x55:
        wrong.append(f"TICK_DIV written with pprot 7: slverr {record['slverr']}, read {got:#x}")
    await env.set_reg("TICK_DIV", RESET["TICK_DIV"])
    assert not wrong, "; ".join(wrong)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def slverr_on_unmapped_and_read_only(dut):
    """Unmapped offsets and writes to read-only registers answer PSLVERR and change nothing."""
    env = ExtEnv(dut, seed=93)
    await env.start()
    quiet_cpus(env)
    wrong = []
    for offset in unmapped_offsets():
        record = await env.access(offset)
        if not record["slverr"] or record["rdata"] != 0:
            wrong.append(f"read of {offset:#05x}: slverr {record['slverr']} data {record['rdata']:#x}")
        record = await env.access(offset, 0xFFFF_FFFF, write=True)
        if not record["slverr"]:
            wrong.append(f"write of {offset:#05x} without PSLVERR")
    before = {name: await env.reg(name) for name in RESET}
    for name in READ_ONLY:
        record = await env.access(REG[name], 0x1234_5678, write=True)
        if not record["slverr"]:
            wrong.append(f"write to read-only {name} without PSLVERR")
    after = {name: await env.reg(name) for name in RESET}
    changed = [name for name in RESET if before[name] != after[name]]
    assert not changed, f"registers changed by unmapped or read-only writes: {changed}"
    caps = [await env.read(TRK_CAP_BASE + 4 * agent) for agent in range(AGENTS)]
    assert caps == [TRK_CAP_RESET] * AGENTS, f"TRK_CAP changed by writes past the last agent: {caps}"
    caps = [await env.read(WR_CAP_BASE + 4 * agent) for agent in range(AGENTS)]
    assert caps == [WR_CAP_RESET] * AGENTS, f"WR_CAP changed by writes past the last agent: {caps}"
    assert not wrong, "; ".join(wrong[:12])
    await env.finish()


# COUNTERS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def counters(dut):
    """Stale messages, evictions, refusals and lock grants and errors are counted; any write clears."""
    env = ExtEnv(dut, seed=94)
    await env.start()
    quiet_cpus(env)
    bridge, cpu1 = env.bridge, env.cpu(1)
    # Two stale messages
    free = 0x58_0000 + LINE_BYTES * 60
    bridge.send_raw_write(free, bytes(LINE_BYTES))
    bridge.send_raw_release(free)
    await env.wait_for(lambda: not bridge.acks, 2000, "write-ack of the stale write-line")
    await env.cycles(20)
    # Four evictions in one set
    lines = set_mates(NUM_WAYS + 4, base=0x59_0000)
    for line in lines:
        count = len(cpu1.completed)
        assert cpu1.request(OP_RD_SHARED, line)
        await completed(env, cpu1, OP_RD_SHARED, line, count)
    # One refusal under H11
    targets = hot_lines(2, base=0x5A_0000 + LINE_BYTES * 40)
    bridge.write(targets[0], bytes([1]) * LINE_BYTES, domain=3, ordered=True, bad_beat=0)
    bridge.write(targets[1], bytes([2]) * LINE_BYTES, domain=3, ordered=True)
    await env.wait_for(lambda: not bridge.trackers and not bridge.acks, 3000, "writes of domain 3")
    # Lock grants and errors
    page = 0x7E00
    await env.set_lock_window(page, page)
    client = env.client(2)
    for index in range(3):
        ticket = client.lock(page << 12 | index * LINE_BYTES)
        await env.wait_for(lambda: ticket["grant"] is not None, 200, "lock-grant")
    ticket = client.lock(0x7D00 << 12)
    await env.wait_for(lambda: ticket["grant"] is not None, 200, "error lock-grant")
    client.unlock(page << 12 | 0x1000 - LINE_BYTES)
    for index in range(3):
        client.unlock(page << 12 | index * LINE_BYTES)
    await env.wait_for(env.locks.settled, 200, "lock-grants")
    await env.cycles(20)
    got = {name: await env.reg(name) for name in COUNTERS}
    expected = {"STALE_COUNT": 2, "EVICT_COUNT": 4, "REFUSE_COUNT": 1, "LOCK_GRANT_COUNT": 3, "LOCK_ERR_COUNT": 2}
    dut._log.info("counters %s, evictions seen by the model %d", got, env.model.stats["evictions"])
    assert got == expected, f"counters {got}, expected {expected}"
    # Clear by any write
    for number, name in enumerate(COUNTERS):
        await env.write(REG[name], 0x1234_5678 if number % 2 else 0, strb=number % 3 * 5)
        value = await env.reg(name)
        assert value == 0, f"{name} reads {value} after a clearing write"
    status = await env.reg("FAULT_STATUS")
    expected_status = (1 << HFC["STALE"]) | (1 << HFC["DATI_DATA_PAR"]) | (1 << HFC["LOCK_ERR"]) | (1 << HFC["RANGE"])
    assert status == expected_status, f"FAULT_STATUS {status:#x}, expected {expected_status:#x}"
    await env.clear_faults()
    await env.finish()


# LINKS AND CONFIGURATION
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def agent_offline(dut):
    """AGENT_OFFLINE takes one link down and holds it; reserved bits change nothing."""
    lines = hot_lines(4)
    env = ExtEnv(dut, seed=95, lines=lines, cpu_rate=0.1)
    await env.start()
    await env.set_reg("AGENT_OFFLINE", 0xFFF0)
    value = await env.reg("AGENT_OFFLINE")
    assert value == 0, f"AGENT_OFFLINE reads {value:#x} after a write of reserved bits only"
    await env.cycles(50)
    assert all(port.up for port in env.ports), "a write of reserved AGENT_OFFLINE bits took a link down"
    port = env.ports[3]
    await env.set_reg("AGENT_OFFLINE", 1 << 3)
    await env.wait_for(lambda: not port.ack_seen, 2000, "agent 3 acknowledge low")
    links = await env.reg("LINK_STATUS")
    assert links & 0xF == 0x7 and links >> 16 & 0x8, f"LINK_STATUS {links:#x} with agent 3 held down"
    await env.cycles(1500)
    links = await env.reg("LINK_STATUS")
    assert not port.ack_seen and links & 0xF == 0x7, f"agent 3 came back while AGENT_OFFLINE held it ({links:#x})"
    assert all(env.ports[a].up for a in range(3)), "another link went down with agent 3"
    await env.set_reg("AGENT_OFFLINE", 0)
    await env.wait_for(lambda: port.up, 3000, "agent 3 link up after AGENT_OFFLINE cleared")
    await env.cycles(10)
    links = await env.reg("LINK_STATUS")
    assert links == 0xF, f"LINK_STATUS {links:#x} once every link is up again"
    await env.cycles(300)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def range_and_lock_window(dut):
    """The served range and the lock window decide which requests get error status."""
    env = ExtEnv(dut, seed=96)
    await env.start()
    quiet_cpus(env)
    cpu = env.cpu(2)
    await env.set_range(0x100, 0x1FF)
    since = env.cycle
    refused = [(0xFF << 12) + 0xFC0, 0x200 << 12, 0xFFF_FFFF << 12]
    served = [0x100 << 12, (0x1FF << 12) + 0xFC0]
    for line in refused:
        env.send_refused(2, OP_RD_ONCE, line)
        env.send_refused(1, OP_GET_OWN, line)
    for line in served:
        count = len(cpu.completed)
        assert cpu.request(OP_RD_SHARED, line)
        await completed(env, cpu, OP_RD_SHARED, line, count)
    await env.wait_for(lambda: not env.core.refused.open, 500, "refused requests answered")
    assert len(env.core.refused.done) == 6
    assert env.faults.codes(since).count(HFC["RANGE"]) == 6, f"fault events {env.faults.codes(since)}"
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF in (0x8000_0000 | 2 << 8 | HFC["RANGE"], 0x8000_0000 | 1 << 8 | HFC["RANGE"]), \
        f"FAULT_FIRST {first:#x} after refusals of agents 1 and 2"
    await env.clear_faults()
    await env.set_range(0, 0x0FFF_FFFF)
    count = len(cpu.completed)
    assert cpu.request(OP_RD_ONCE, refused[0])
    await completed(env, cpu, OP_RD_ONCE, refused[0], count)
    # Lock window inside the range
    window = 0x150
    await env.set_lock_window(window, window)
    env.send_refused(3, OP_RD_SHARED, window << 12)
    await env.wait_for(lambda: not env.core.refused.open, 500, "refused request inside the lock window")
    ticket = env.client(3).lock(window << 12)
    await env.wait_for(lambda: ticket["grant"] is not None, 200, "lock-grant inside the window")
    assert not ticket["grant"][3], "a lock inside the window was refused"
    env.client(3).unlock(window << 12)
    await env.wait_for(env.locks.settled, 100, "lock settled")
    await env.set_lock_window(window + 1, window)
    ticket = env.client(3).lock(window << 12)
    await env.wait_for(lambda: ticket["grant"] is not None, 200, "lock-grant with the window empty")
    assert ticket["grant"][3], "a lock was granted with LOCK_LIMIT below LOCK_BASE"
    count = len(cpu.completed)
    assert cpu.request(OP_RD_SHARED, window << 12)
    await completed(env, cpu, OP_RD_SHARED, window << 12, count)
    await env.clear_faults()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def tracker_cap(dut):
    """TRK_CAP limits the trackers of one agent, 0 stops it, and the other agents are not limited."""
    env = ExtEnv(dut, seed=97, latency=150, mem_valid_stall=0.0, mem_ready_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    lines1 = hot_lines(6, base=0x5C_0000)
    lines2 = hot_lines(6, base=0x5D_0000)
    await env.write(TRK_CAP_BASE + 4 * 1, 2)
    peak = {1: 0, 2: 0}

    def open_reads(lines):
        return sum(1 for read in env.memory.reads if read["line"] in lines)

    for line in lines1:
        assert cpu1.request(OP_RD_ONCE, line)
    for line in lines2:
        assert cpu2.request(OP_RD_ONCE, line)
    for _ in range(3000):
        peak[1] = max(peak[1], open_reads(lines1))
        peak[2] = max(peak[2], open_reads(lines2))
        if not cpu1.outstanding and not cpu2.outstanding:
            break
        await env.step()
    assert not cpu1.outstanding and not cpu2.outstanding, "reads under a tracker cap never finished"
    dut._log.info("most memory reads open at once: agent 1 (cap 2) %d, agent 2 (cap 32) %d", peak[1], peak[2])
    assert peak[1] == 2, f"agent 1 with TRK_CAP 2 had {peak[1]} memory reads open at once"
    assert peak[2] > 2, f"agent 2 was limited too ({peak[2]} reads at once)"
    # Cap of zero
    await env.write(TRK_CAP_BASE + 4 * 1, 0)
    line = hot_lines(1, base=0x5E_0000)[0]
    count = len(cpu1.completed)
    assert cpu1.request(OP_RD_ONCE, line)
    await env.cycles(400)
    assert len(cpu1.completed) == count and not open_reads([line]), "a request went on with TRK_CAP 0"
    await env.write(TRK_CAP_BASE + 4 * 1, 1)
    await completed(env, cpu1, OP_RD_ONCE, line, count)
    await env.write(TRK_CAP_BASE + 4 * 1, TRK_CAP_RESET)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_cap(dut):
    """WR_CAP limits the write entries of one agent, 0 stops its write-lines, and the other agents are not limited."""
    env = ExtEnv(dut, seed=99, latency=150, mem_valid_stall=0.0, mem_ready_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)
    lines = {1: hot_lines(6, base=0x5C_4000), 2: hot_lines(6, base=0x5D_4000)}

    async def own(cpu, owned):
        count = len(cpu.completed)
        for line in owned:
            assert cpu.request(OP_RD_UNIQUE, line)
        await env.wait_for(lambda: len(cpu.completed) >= count + len(owned), 3000,
                           f"agent {cpu.index} owns {len(owned)} lines")

    def open_writes(owned):
        return sum(1 for line, _ in env.memory.aws.values() if line in owned)

    await own(cpu1, lines[1])
    await own(cpu2, lines[2])
    await env.write(WR_CAP_BASE + 4 * 1, 2)
    peak = {1: 0, 2: 0}
    for line in lines[1]:
        cpu1.write_back(line)
    for line in lines[2]:
        cpu2.write_back(line)
    for _ in range(3000):
        for a in peak:
            peak[a] = max(peak[a], open_writes(lines[a]))
        if not cpu1.wr_pending and not cpu2.wr_pending:
            break
        await env.step()
    assert not cpu1.wr_pending and not cpu2.wr_pending, "write-backs under a write cap never finished"
    dut._log.info("most memory writes open at once: agent 1 (cap 2) %d, agent 2 (cap 32) %d", peak[1], peak[2])
    assert peak[1] == 2, f"agent 1 with WR_CAP 2 had {peak[1]} memory writes open at once"
    assert peak[2] > 2, f"agent 2 was limited too ({peak[2]} writes at once)"
    # Cap of zero
    await env.write(WR_CAP_BASE + 4 * 1, 0)
    line = hot_lines(1, base=0x5E_4000)[0]
    await own(cpu1, [line])
    before = env.memory.line(line)
    cpu1.write_back(line)
    await env.cycles(400)
    assert cpu1.wr_pending and env.memory.line(line) == before, "a write-line went on with WR_CAP 0"
    await env.write(WR_CAP_BASE + 4 * 1, 1)
    await env.wait_for(lambda: not cpu1.wr_pending, 2000, "agent 1's write-line with WR_CAP 1")
    assert env.memory.line(line) != before, "the write-line under WR_CAP 1 left memory unchanged"
    await env.write(WR_CAP_BASE + 4 * 1, WR_CAP_RESET)
    await env.finish()


# HEADER AGAINST THE MAP
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def header_offsets(dut):
    """The C header's offsets and reset values agree with the specification's map and the hardware."""
    defines = header_defines()
    table = spec_map()
    wrong = []
    for name, (offset, _, _) in table.items():
        if name.startswith(("TRK_CAP", "WR_CAP")):
            continue
        value = defines.get(f"CKB_HN_REG_{name}")
        if value is None or value != int(offset.replace("_", ""), 16):
            wrong.append(f"{name}: header {value}, map {offset}")
        if REG.get(name) != int(offset, 16):
            wrong.append(f"{name}: testbench offset {REG.get(name)}, map {offset}")
    named = {name[len("CKB_HN_REG_"):] for name in defines if name.startswith("CKB_HN_REG_")}
    per_agent = {"TRK_CAP_BASE", "TRK_CAP_STRIDE", "WR_CAP_BASE", "WR_CAP_STRIDE"}
    extra = named - set(table) - per_agent
    if not any(name.startswith("TRK_CAP") for name in table):
        wrong.append("no TRK_CAP row in the map")
    if not any(name.startswith("WR_CAP") for name in table):
        wrong.append("no WR_CAP row in the map")
    if extra:
        wrong.append(f"header offsets not in the map: {sorted(extra)}")
    if defines.get("CKB_HN_REG_TRK_CAP_BASE") != TRK_CAP_BASE or defines.get("CKB_HN_REG_TRK_CAP_STRIDE") != 4:
        wrong.append("TRK_CAP base or stride differ from 0x100 + 4 a")
    if defines.get("CKB_HN_REG_WR_CAP_BASE") != WR_CAP_BASE or defines.get("CKB_HN_REG_WR_CAP_STRIDE") != 4:
        wrong.append("WR_CAP base or stride differ from 0x140 + 4 a")
    for name, reset in RESET.items():
        macro = f"CKB_HN_{name}_RESET"
        if macro in defines and defines[macro] != reset:
            wrong.append(f"{macro} {defines[macro]:#x}, map reset {reset:#x}")
    if defines.get("CKB_HN_TRK_CAP_RESET") != TRK_CAP_RESET:
        wrong.append("CKB_HN_TRK_CAP_RESET differs from the map")
    if defines.get("CKB_HN_WR_CAP_RESET") != WR_CAP_RESET:
        wrong.append("CKB_HN_WR_CAP_RESET differs from the map")
    assert not wrong, "; ".join(wrong)
    env = ExtEnv(dut, seed=98)
    await env.start(wait_links=False)
    for name in sorted(named - per_agent):
        record = await env.access(defines[f"CKB_HN_REG_{name}"])
        if record["slverr"]:
            wrong.append(f"header offset {name} answers PSLVERR")
    for agent in range(AGENTS):
        record = await env.access(defines["CKB_HN_REG_TRK_CAP_BASE"] + agent * defines["CKB_HN_REG_TRK_CAP_STRIDE"])
        if record["slverr"] or record["rdata"] != TRK_CAP_RESET:
            wrong.append(f"TRK_CAP of agent {agent} at the header's offset: {record}")
        record = await env.access(defines["CKB_HN_REG_WR_CAP_BASE"] + agent * defines["CKB_HN_REG_WR_CAP_STRIDE"])
        if record["slverr"] or record["rdata"] != WR_CAP_RESET:
            wrong.append(f"WR_CAP of agent {agent} at the header's offset: {record}")
    assert not wrong, "; ".join(wrong)
    await env.wait_links()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def header_fault_classes(dut):
    """The header's fault codes and code sets agree with the specification's fault code table."""
    codes = spec_fault_codes()
    defines = header_defines()
    sets = header_sets()
    wrong = []
    for name, (code, action) in codes.items():
        macro = "CKB_HN_FC_" + name[len("HFC_"):]
        if defines.get(macro) != code:
            wrong.append(f"{macro} {defines.get(macro)}, specification {code}")
    fatal = {code for code, action in codes.values() if "fatal" in action}
    contain = {code for code, action in codes.values() if "agent's link taken down" in action}
    stop = {code for code, action in codes.values() if "every link" in action}
    for macro, expected in (("CKB_HN_FATAL_DEFAULT", fatal), ("CKB_HN_PORT_CONTAIN_CODES", contain),
                            ("CKB_HN_STOP_CODES", stop)):
        if sets.get(macro) != expected:
            wrong.append(f"{macro} names codes {sorted(sets.get(macro, ()))}, the specification's table "
                         f"{sorted(expected)}")
    assert not wrong, "; ".join(wrong)
