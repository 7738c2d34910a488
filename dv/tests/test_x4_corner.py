import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import (
    DATA_BYTES,
    PORTS,
    QOS_RESET,
    X4Env,
    hold_w_beats,
    qos_value,
    release_w_beats,
    set_w_fault,
)
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_SNP_RSP, OP_WR_LINE

LIMIT_US = 800
RETRY_MAX = 4
FULL = (1 << DATA_BYTES) - 1
BEATS_PER_LINE = bm.LINE_BYTES // DATA_BYTES


def base_of(port):
    return 0x100_0000 * (port + 1)


def write_line_order(env, lines):
    return [record.line for record in env.home.log if record.agent == 0 and record.line in lines]


def background_writes(env, rng, ports, count, offset):
    for _ in range(count):
        port = rng.choice(ports)
        env.write(awid=rng.randrange(16), addr=base_of(port) + offset + 64 * rng.randrange(64),
                  length=BEATS_PER_LINE, port=port)


async def first_cycle_access(env, offset):
    """A write and a read on every port and a register read, presented as reset ends."""
    handles = []
    for port in range(PORTS):
        handles.append(env.write(awid=2, addr=base_of(port) + offset, length=BEATS_PER_LINE,
                                 port=port))
        handles.append(env.read(arid=2, addr=base_of(port) + offset + 0x1000,
                                length=BEATS_PER_LINE, port=port))
    ident = await env.reg_read(bm.REG_ID)
    if ident != (bm.ID_MAGIC << 16) | (PORTS << 8) | bm.ID_VERSION:
        env.error(f"ID reads {ident:#x} in the first access after reset")
    for handle in handles:
        await handle.wait()


# SNOOP STEALS A LINE HELD BEHIND AN OLDER WRITE
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def steal_behind_older_write(dut):
    """Line B is owned behind line A of its domain; a CPU takes B and the bridge fetches it again.

    Port 2 runs per ID with A and B on one ID, port 3 runs per-port strict with two IDs.
    Ports 0 and 1 carry other writes meanwhile.
    """
    env = X4Env(dut, seed=401, backpressure=0, gaps=0)
    await env.start()
    await env.set_dmode(bm.DMODE_PER_PORT, port=3)
    flits = FlitLog(env.fabric)
    rng = random.Random(401)
    cases = {2: (9, 9), 3: (4, 7)}
    cpus = {2: env.add_cpu(2), 3: env.add_cpu(3)}
    lines = {port: (base_of(port) + 0x41_0000, base_of(port) + 0x41_2000) for port in cases}
    stolen = set()

    def on_flit(cycle, channel, what):
        if channel != "rsp" or what.op != OP_GRANT:
            return
        for port, (_, line_b) in lines.items():
            if what.line == line_b and port not in stolen:
                stolen.add(port)
                cpus[port].write(line_b + 60, bytes([0x50 + port] * 4))

    env.fabric.link.on_flit.append(on_flit)
    for port, (id_a, id_b) in cases.items():
        line_a, line_b = lines[port]
        env.home.delay_next(OP_GRANT, line_a, 400)
        env.write(awid=id_a, addr=line_a, length=BEATS_PER_LINE, port=port)
        env.write(awid=id_b, addr=line_b, length=1, strobes=[FULL], port=port)
    background_writes(env, rng, [0, 1], 24, 0x20_0000)
    await env.wait_all(timeout_cycles=6000)
    for port, cpu in cpus.items():
        await env.fabric.wait_for(cpu.idle, 5000, f"CPU write on port {port}'s line")
        cpu.writeback(lines[port][1])
        await env.fabric.wait_for(cpu.idle, 5000, "CPU write-back")

    for port, (line_a, line_b) in lines.items():
        where = f"port {port}"
        if port not in stolen:
            env.error(f"{where}: line B was never granted while A waited")
            continue
        responses = flits.messages("srsp", OP_SNP_RSP, line_b)
        if not responses or responses[0][1].pending:
            env.error(f"{where}: snoop on line B, owned behind line A, was not answered RETURNED")
        requests = flits.messages("req", OP_GET_OWN, line_b)
        if not 2 <= len(requests) <= RETRY_MAX + 1:
            env.error(f"{where}: line B was requested {len(requests)} times, 2 to "
                      f"{RETRY_MAX + 1} expected")
        order = write_line_order(env, [line_a, line_b])
        if order != [line_a, line_b]:
            env.error(f"{where}: write-lines reached the home as {[hex(x) for x in order]}, "
                      f"A then B expected")
        if env.home.read_line(line_b)[60:64] != bytes([0x50 + port] * 4):
            env.error(f"{where}: CPU bytes of line B lost")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def retry_bound_under_repeated_steals(dut):
    """Every grant of a line held behind an older write on port 1 is stolen; the bound holds."""
    retry_max = 2
    env = X4Env(dut, seed=402, backpressure=0, gaps=0)
    await env.start()
    await env.reg_write(bm.REG_RETRY_MAX, retry_max)
    flits = FlitLog(env.fabric)
    rng = random.Random(402)
    cpus = [env.add_cpu(agent) for agent in (9, 10)]
    line_a = base_of(1) + 0x4F_0000
    line_b = base_of(1) + 0x4F_2000
    env.home.delay_next(OP_GRANT, line_a, 800)
    steals = []

    def on_flit(cycle, channel, what):
        if channel == "rsp" and what.op == OP_GRANT and what.line == line_b:
            cpu = cpus[len(steals) % 2]
            steals.append(cycle)
            cpu.write(line_b + 56 + 4 * (len(steals) % 2), bytes([len(steals)]) * 4)

    env.fabric.link.on_flit.append(on_flit)
    env.write(awid=6, addr=line_a, length=BEATS_PER_LINE, port=1)
    env.write(awid=6, addr=line_b, length=BEATS_PER_LINE, strobes=[FULL, FULL, FULL, 0], port=1)
    background_writes(env, rng, [0, 2, 3], 30, 0x30_0000)
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU writes")

    requests = flits.messages("req", OP_GET_OWN, line_b)
    returned = [msg for _, msg in flits.messages("srsp", OP_SNP_RSP, line_b) if not msg.pending]
    env.log.info("line B: %d get-ownerships, %d grants stolen, %d RETURNED", len(requests),
                 len(steals), len(returned))
    if len(returned) != retry_max:
        env.error(f"line B was given up {len(returned)} times, RETRY_MAX is {retry_max}")
    if len(requests) > retry_max + 1:
        env.error(f"line B was requested {len(requests)} times, at most {retry_max + 1} allowed")
    order = write_line_order(env, [line_a, line_b])
    if order != [line_a, line_b]:
        env.error(f"write-lines reached the home as {[hex(x) for x in order]}, A then B expected")
    env.check_memory()
    await env.finish()


# ZERO STROBES ACROSS A LINE BOUNDARY
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def zero_strobes_across_a_line_boundary(dut):
    """Bursts whose strobes are zero on one side of a line boundary, on every port at once."""
    env = X4Env(dut, seed=403)
    await env.start()
    flits = FlitLog(env.fabric)
    untouched = []
    for port in range(PORTS):
        base = base_of(port) + 0x40_0000

        # Two beats over two lines, the first line's beat without strobes
        handle = env.write(awid=5, addr=base + 0x30, length=2, strobes=[0, FULL], port=port)
        assert handle.expect.null_pieces == 1 and len(handle.expect.lines) == 1
        untouched.append(base)

        # Six beats over three lines, the middle line without strobes
        handle = env.write(awid=5, addr=base + 0x1030, length=6,
                           strobes=[FULL, 0, 0, 0, 0, FULL], port=port)
        assert len(handle.expect.lines) == 2
        untouched.append(base + 0x1040)

        # Unaligned start, zero strobes on the second line only
        env.write(awid=5, addr=base + 0x2028, length=3, strobes=[FULL, FULL, 0], port=port)
        untouched.append(base + 0x2040)

        # Narrow beats across the boundary, strobes only after it
        env.write(awid=6, addr=base + 0x3038, length=4, size=2, strobes=[0, 0, FULL, FULL],
                  port=port)
        untouched.append(base + 0x3000)

        # WRAP over two lines where both pieces of the first line have no strobes
        env.write(awid=7, addr=base + 0x4050, length=8, burst=bm.WRAP,
                  strobes=[0, 0, 0, FULL, FULL, FULL, FULL, 0], port=port)
        untouched.append(base + 0x4040)

        # No strobe at all: nothing is written and the burst completes OKAY
        empty = env.write(awid=8, addr=base + 0x5020, length=8, strobes=[0] * 8, port=port)
        assert not empty.expect.lines and empty.expect.resp == {bm.OKAY}
        untouched += [base + 0x5000, base + 0x5040, base + 0x5080]
    before = {line: env.home.read_line(line) for line in untouched}
    await env.wait_all()
    env.check_memory()

    for line, data in before.items():
        if env.home.read_line(line) != data:
            env.error(f"line {line:#x} changed although its strobes were zero")
        requests = [msg for _, msg in flits.messages("req") if msg.line == line]
        if requests:
            env.error(f"line {line:#x} without strobes sent {len(requests)} requests to the home")
    await env.finish()


# W PARITY ON A LATER BEAT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_parity_after_committed_lines(dut):
    """A W parity fault in the fourth line of a burst, in each domain mode and parity kind.

    Lines handed on before the fault stay written. A later write of a failed ordered domain is
    refused, while the relaxed port keeps writing.
    """
    env = X4Env(dut, seed=404)
    await env.start()
    await env.set_dmode(bm.DMODE_PER_PORT, apply=False, port=2)
    await env.set_dmode(bm.DMODE_RELAXED, apply=False, port=3)
    await env.apply()
    beats = 4 * BEATS_PER_LINE
    cases = ((1, 10, "data", 13), (2, 11, "strobe", 14), (3, 12, "last", beats - 1),
             (0, 13, "data", 3 * BEATS_PER_LINE))
    bad = {}
    for port, awid, kind, beat in cases:
        handle = env.write(awid=awid, addr=base_of(port) + 0x50_0000, length=beats,
                           w_par_beat=beat, port=port)
        set_w_fault(env, handle, kind)
        assert len(handle.expect.lines) == 3
        bad[port] = handle
    for handle in bad.values():
        await handle.wait()

    # A flag behind the lost data; the strict port's flag uses another ID
    flags = {}
    for port, awid, _, _ in cases:
        flag_id = awid + 1 if port == 2 else awid
        flags[port] = env.write(awid=flag_id, addr=base_of(port) + 0x50_0800, length=1, size=0,
                                data=b"\x01", port=port)
    for port, flag in flags.items():
        expected = {bm.OKAY} if port == 3 else {bm.SLVERR}
        assert flag.expect.resp == expected, (port, flag.expect.describe())
        await flag.wait()
    await env.wait_all()
    env.check_memory()
    for port, handle in bad.items():
        lines = [line.line for line in handle.expect.lines]
        if write_line_order(env, lines) != lines:
            env.error(f"port {port}: the three lines before the fault were not written in order")
    await env.check_failed_domains()
    for port, awid, _, _ in cases:
        env.write(awid=awid, addr=base_of(port) + 0x50_1000, length=2 * BEATS_PER_LINE, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def w_parity_after_earlier_lines_are_visible(dut):
    """The faulty beat is sent only once the burst's first three lines are at the home."""
    env = X4Env(dut, seed=405, backpressure=0, gaps=0)
    await env.start()
    rng = random.Random(405)
    port = 2
    beats = 4 * BEATS_PER_LINE
    bad_beat = 3 * BEATS_PER_LINE + 1
    handle = env.write(awid=13, addr=base_of(port) + 0x48_0000, length=beats, w_par_beat=bad_beat,
                       port=port)
    hold_w_beats(env, handle, 3 * BEATS_PER_LINE)
    lines = [line.line for line in handle.expect.lines]
    background_writes(env, rng, [0, 1, 3], 24, 0x48_0000)
    await env.fabric.wait_for(lambda: len(write_line_order(env, lines)) == 3, 3000,
                              "three write-lines of the burst at the home")
    release_w_beats(env, handle)
    await handle.wait()
    if handle.bresp != bm.SLVERR:
        env.error(f"burst with a W parity fault answered {bm.RESP_NAMES[handle.bresp]}")
    env.check_memory()
    await env.check_failed_domains()
    env.write(awid=13, addr=base_of(port) + 0x48_1000, length=BEATS_PER_LINE, port=port)
    await env.finish()


# RECONFIGURATION DURING A FLUSH
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_during_flush(dut):
    """A running transfer is aborted by a flush, and applies during the flush and in the safe
    state are rejected. Both ports stay marked and the first apply after resume takes them."""
    env = X4Env(dut, seed=406, backpressure=0, gaps=0)
    await env.start()

    # A held grant keeps port 1 busy, so its transfer and then the flush wait for it
    held_line = base_of(1) + 0x5000
    env.home.delay_next(OP_GRANT, held_line, 700)
    held = env.write(awid=2, addr=held_line, length=BEATS_PER_LINE, port=1)
    for port in (0, 2, 3):
        env.write(awid=3, addr=base_of(port) + 0x6000, length=2 * BEATS_PER_LINE, port=port)
    await env.fabric.wait_for(lambda: held.aw_cycle is not None, 500, "the held write's AW")
    await ClockCycles(dut.clk, 20)

    def status(state):
        return state & 3, (state >> 4) & 7

    await env.reg_write(bm.port_reg(1, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(1, bm.DMODE_RELAXED)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    seen = status(await env.reg_read(bm.REG_STATE))
    if seen != (bm.STATE_RUN, bm.APPLY_BUSY):
        env.error(f"apply on a busy port: state and apply status {seen}, RUN and BUSY expected")

    # The flush aborts the transfer
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    seen = status(await env.reg_read(bm.REG_STATE))
    if seen != (bm.STATE_FLUSH, bm.APPLY_ABORTED):
        env.error(f"flush during a transfer: state and apply status {seen}, FLUSH and ABORTED "
                  f"expected")

    # An apply in the flush is rejected and changes nothing
    await env.reg_write(bm.port_reg(2, bm.REG_PORT_DMODE), bm.DMODE_PER_PORT)
    env.model.set_dmode(2, bm.DMODE_PER_PORT)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    seen = status(await env.reg_read(bm.REG_STATE))
    if seen != (bm.STATE_FLUSH, bm.APPLY_REJECTED):
        env.error(f"apply during the flush: state and apply status {seen}, FLUSH and REJECTED "
                  f"expected")
    for port in (1, 2):
        active = await env.reg_read(bm.port_reg(port, bm.REG_PORT_DMODE, active=True))
        if active != bm.DMODE_PER_ID:
            env.error(f"port {port} active DMODE {active} after an aborted or rejected apply")

    # The flush still ends in time, and an apply in the safe state is rejected too
    await env.wait_state(bm.STATE_SAFE)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    seen = status(await env.reg_read(bm.REG_STATE))
    if seen != (bm.STATE_SAFE, bm.APPLY_REJECTED):
        env.error(f"apply in the safe state: state and apply status {seen}, SAFE and REJECTED "
                  f"expected")
    await env.wait_all()
    if held.bresp != bm.SLVERR:
        env.error(f"write whose grant arrived after the flush answered "
                  f"{bm.RESP_NAMES[held.bresp]}, SLVERR expected")
    await env.check_failed_domains()

    # Resume; the next apply takes both marked ports
    await env.resume()
    await env.apply()
    for port in range(PORTS):
        env.write(awid=4, addr=base_of(port) + 0x7000, length=2 * BEATS_PER_LINE, port=port)
        env.write(awid=5, addr=base_of(port) + 0x7100, length=BEATS_PER_LINE, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_and_flush_in_one_write(dut):
    """The flush wins and the apply is rejected; the port stays marked for the next apply."""
    env = X4Env(dut, seed=407)
    await env.start()
    await env.reg_write(bm.port_reg(3, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(3, bm.DMODE_RELAXED)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY | bm.CMD_FLUSH)
    env.model.enter_flush()
    state = await env.wait_state(bm.STATE_SAFE)
    active = await env.reg_read(bm.port_reg(3, bm.REG_PORT_DMODE, active=True))
    if (state >> 4) & 7 != bm.APPLY_REJECTED or active != bm.DMODE_PER_ID:
        env.error(f"apply with a flush in one write: STATE {state:#x}, active DMODE {active}")
    await env.resume()
    await env.apply()
    env.write(awid=2, addr=base_of(3) + 0x1000, length=BEATS_PER_LINE, port=3)
    await env.finish()


# RESET WITH SNOOPS OUTSTANDING
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_with_snoops_outstanding(dut):
    """Resets while CPUs and every port contend for shared lines, each followed by an access in
    the first cycle after reset: once as a snoop reaches the bridge, once after an answer."""
    env = X4Env(dut, seed=408)
    await env.start()
    rng = random.Random(408)
    cpus = [env.add_cpu(agent) for agent in (1, 2, 3)]
    shared = [0x50_0000 + 64 * line for line in range(4)]
    env.shared_lines = set(shared)
    snoop_seen = []
    env.fabric.link.on_flit.append(
        lambda cycle, channel, what: snoop_seen.append(cycle) if channel == "snp" else None)

    def contend(count):
        for _ in range(count):
            rng.choice(cpus).write(rng.choice(shared) + 32, env.random_bytes(32))
        for _ in range(count):
            port = rng.randrange(PORTS)
            env.write(awid=rng.randrange(4), addr=rng.choice(shared), length=2, port=port)

    for number, trigger in enumerate(("snoop", "answer")):
        contend(30)
        snoop_seen.clear()
        if trigger == "snoop":
            await env.fabric.wait_for(lambda: snoop_seen, 20000, "a snoop")
        else:
            answered = env.fabric.link.counts["srsp"]
            await env.fabric.wait_for(lambda: env.fabric.link.counts["srsp"] > answered, 20000,
                                      "a snoop response")
        await env.reset(link_up=False)
        await first_cycle_access(env, 0x60_0000 + 0x1_0000 * number)
    contend(20)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.fabric.wait_idle()
    env.check_memory()
    await env.finish()


# A CAP OF ZERO MEETS A FLUSH
@cocotb.parametrize(cap=["wr_trk", "rd_trk", "wr_slot", "rd_slot"])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def zero_cap_then_flush(dut, cap):
    """One of port 3's caps is 0, so its accepted bursts of that kind wait in front of the engine.
    A flush must still answer them SLVERR, after which port 3 is idle and takes a new cap."""
    env = X4Env(dut, seed=409, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    capped = 3
    others = [port for port in range(PORTS) if port != capped]
    kind = "write" if cap.startswith("wr") else "read"
    await env.set_qos(capped, qos_value(**dict(QOS_RESET, **{cap: 0})))
    stuck = []
    for number in range(3):
        addr = base_of(capped) + 0x9000 + 64 * number
        if kind == "write":
            stuck.append(env.write(awid=number, addr=addr, length=BEATS_PER_LINE, port=capped))
        else:
            stuck.append(env.read(arid=number, addr=addr, length=BEATS_PER_LINE, port=capped))
    for port in others:
        env.write(awid=1, addr=base_of(port) + 0x9000, length=BEATS_PER_LINE, port=port)
        env.read(arid=1, addr=base_of(port) + 0x9000, length=BEATS_PER_LINE, port=port)
    await env.wait_all(ports=others)
    await ClockCycles(dut.clk, 500)
    lines = {base_of(capped) + 0x9000 + 64 * number for number in range(3)}
    if any(handle.done.is_set() for handle in stuck):
        env.error(f"a {kind} of the port with a {cap} cap of 0 was answered")
    if any(msg.line in lines for _, msg in flits.messages("req")):
        env.error(f"a {kind} of the port with a {cap} cap of 0 reached the fabric")

    took = await env.flush()
    dut._log.info("flush with %ss held by a cap of 0 took %d cycles", kind, took)
    await env.wait_all(timeout_cycles=4000)
    for handle in stuck:
        answers = [handle.bresp] if kind == "write" else handle.rresp
        if set(answers) != {bm.SLVERR}:
            env.error(f"{kind} held by a cap of 0 answered {answers} after the flush, SLVERR "
                      f"expected")
    await env.check_failed_domains()
    await env.resume()
    await env.set_qos(capped, qos_value(**QOS_RESET))
    for port in range(PORTS):
        env.write(awid=2, addr=base_of(port) + 0xA000, length=BEATS_PER_LINE, port=port)
        env.read(arid=2, addr=base_of(port) + 0xA000, length=BEATS_PER_LINE, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()


# RESET DURING A TRANSFER AND DURING A FLUSH
@cocotb.parametrize(during=["transfer", "flush"])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_during_transfer_or_flush(dut, during):
    """A reset while a transfer waits for a busy port, or while a flush waits for a held grant,
    returns every register to its reset value and the bridge works at once."""
    env = X4Env(dut, seed=410, backpressure=0, gaps=0)
    await env.start()
    held_line = base_of(1) + 0x3000
    env.home.delay_next(OP_GRANT, held_line, 600)
    held = env.write(awid=1, addr=held_line, length=BEATS_PER_LINE, port=1)
    await env.fabric.wait_for(lambda: held.aw_cycle is not None, 500, "the held write's AW")
    await env.reg_write(bm.port_reg(1, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    await env.reg_write(bm.port_reg(2, bm.REG_PORT_QOS), qos_value(**dict(QOS_RESET, weight=5)))
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    expected_state = bm.STATE_RUN
    if during == "flush":
        await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
        env.model.enter_flush()
        env.relax_outstanding()
        expected_state = bm.STATE_FLUSH
    state = await env.reg_read(bm.REG_STATE)
    if state & 3 != expected_state:
        env.error(f"STATE {state:#x} before the reset, state {expected_state} expected")
    await ClockCycles(dut.clk, 50)

    await env.reset(cycles=3)
    state = await env.reg_read(bm.REG_STATE)
    if state & 0xF3 != bm.STATE_RUN:
        env.error(f"STATE {state:#x} after the reset, RUN with apply status IDLE expected")
    for port in range(PORTS):
        for active in (False, True):
            mode = await env.reg_read(bm.port_reg(port, bm.REG_PORT_DMODE, active))
            qos = await env.reg_read(bm.port_reg(port, bm.REG_PORT_QOS, active))
            if mode != bm.DMODE_PER_ID or qos != qos_value(**QOS_RESET):
                env.error(f"port {port} {'active' if active else 'shadow'} DMODE {mode} QOS "
                          f"{qos:#x} after the reset")
    for port in range(PORTS):
        env.write(awid=3, addr=base_of(port) + 0x3100, length=BEATS_PER_LINE, port=port)
        env.read(arid=3, addr=base_of(port) + 0x3100, length=BEATS_PER_LINE, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()
