import cocotb

from dv.env.hn_ext import FAULT_LIMIT, HFC, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import completed, hot_lines, own_line, quiet_cpus
from dv.model.hn_flit import (
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RELEASE,
    OP_SNP_RSP,
    Msg,
)

LIMIT_US = 600
LINK_LIMIT = 12000  # cycles for a contained link to come back through the handshake
TRK_CAP_FULL = 32
WINDOW_PAGE = 0x7E00
CRD_MAX = 64
BAD_OPCODES = (0, OP_GRANT, 14, 15)


async def contained(env, agent, code, cause):
    """Runs cause(), which returns the cycle of the offending transfer or None, and checks that only the
    agent's link goes down with code, is reported within the fault limit and comes back."""
    ups = [len(ups) for ups in env.core.ups]
    downs = [len(downs) for downs in env.core.downs]
    start = env.cycle
    when = await cause()
    seen = await env.wait_fault(code, start, limit=400)
    assert when is None or seen - when <= FAULT_LIMIT, f"code {code} reported {seen - when} cycles after its cause"
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | agent << 8 | code, \
        f"FAULT_FIRST {first:#x}, code {code} of agent {agent} expected"
    await env.wait_for(lambda: len(env.core.ups[agent]) > ups[agent] and env.ports[agent].up, LINK_LIMIT,
                       f"agent {agent} back through the handshake")
    lost = [len(env.core.downs[a]) - downs[a] for a in range(len(env.ports))]
    assert lost == [int(a == agent) for a in range(len(env.ports))], f"links lost per agent {lost}"
    await env.clear_faults()
    return seen


def req_cycle(env, agent, since):
    found = [cycle for cycle, a, channel, _ in env.core.flit_log if a == agent and channel == "req" and cycle >= since]
    return found[-1] if found else None


# PROTOCOL FAULTS ON REQ
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def req_protocol_faults(dut):
    """REQ flits with an opcode the home does not take, with the other class bit, and past the
    acquire credits each take only that agent's link down with HFC_NO_CREDIT."""
    env = ExtEnv(dut, seed=131, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    port = env.ports[2]
    line = hot_lines(1, base=0x78_0000)[0]

    for op in BAD_OPCODES:
        async def bad_opcode():
            env.core.bypass.append((2, "req"))
            since = env.cycle
            port.send_req(Msg(op, txn=0x40, addr=line))
            await env.wait_for(lambda: not port.acq_q, 50, f"REQ flit with opcode {op}")
            return req_cycle(env, 2, since)

        await contained(env, 2, HFC["NO_CREDIT"], bad_opcode)

    for op, rel_class in ((OP_RD_ONCE, True), (OP_RELEASE, False)):
        async def wrong_class():
            env.core.bypass.append((2, "req"))
            since = env.cycle
            port.send_req(Msg(op, txn=0x41, addr=line), rel_class=rel_class)
            await env.wait_for(lambda: port.idle(), 50, "REQ flit with the other class bit")
            return req_cycle(env, 2, since)

        await contained(env, 2, HFC["NO_CREDIT"], wrong_class)

    # A cap of zero keeps the acquire queue from draining, so the flits past the 16 credits meet an
    # empty pool.
    async def past_the_credits():
        await env.write(TRK_CAP_BASE + 4 * 2, 0)
        await env.wait_for(lambda: port.held["acq"] == 16, 200, "agent 2 holding every acquire credit")
        port.held["acq"] += 8
        cpu2 = env.cpu(2)
        for number, target in enumerate(hot_lines(24, base=0x79_0000)):
            assert cpu2.request(OP_RD_ONCE, target), f"read {number} refused by the agent"
        await env.wait_for(lambda: not port.acq_q, 200, "24 reads sent")
        return None

    await contained(env, 2, HFC["NO_CREDIT"], past_the_credits)
    await env.write(TRK_CAP_BASE + 4 * 2, TRK_CAP_FULL)
    count = len(env.cpu(2).completed)
    assert env.cpu(2).request(OP_RD_SHARED, line)
    await completed(env, env.cpu(2), OP_RD_SHARED, line, count)
    await env.finish()


# CREDITS THE AGENT GRANTS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def outbound_pool_full_and_overflow(dut):
    """Agents grant the full 64 credits of every pool; a 65th SNP credit of agent 3 is a protocol fault."""
    env = ExtEnv(dut, seed=132, grants={"snp": CRD_MAX, "rsp": CRD_MAX, "dato": CRD_MAX})
    await env.start()
    quiet_cpus(env)
    port = env.ports[3]
    await env.wait_for(lambda: all(port.home_held[pool] == CRD_MAX for pool in port.grants), 400,
                       "agent 3 granting 64 credits in each pool")
    lines = hot_lines(4, base=0x7A_0000)
    cpu3 = env.cpu(3)
    for line in lines:
        count = len(cpu3.completed)
        assert cpu3.request(OP_RD_SHARED, line)
        await completed(env, cpu3, OP_RD_SHARED, line, count)

    async def extra_credit():
        await env.wait_for(lambda: port.home_held["snp"] == CRD_MAX and not port.owed["snp"], 200,
                           "every SNP credit of agent 3 with the home")
        port.home_held["snp"] -= 1
        port.owed["snp"] += 1
        return None

    await contained(env, 3, HFC["NO_CREDIT"], extra_credit)
    for line in lines:
        count = len(cpu3.completed)
        assert cpu3.request(OP_RD_SHARED, line)
        await completed(env, cpu3, OP_RD_SHARED, line, count)
    await env.finish()


# TWO FAULTS OF ONE PORT IN ONE CYCLE
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def two_header_faults_in_one_cycle(dut):
    """A REQ and an SRSP flit with bad parity in one cycle: both codes are reported, one per cycle."""
    env = ExtEnv(dut, seed=133, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    port = env.ports[2]
    await env.wait_for(lambda: port.held["srsp"] and port.held["acq"], 200, "agent 2 holding credits")
    ups = len(env.core.ups[2])
    start = env.cycle
    env.core.bypass += [(2, "req"), (2, "srsp")]
    flips = [env.core.flip_pin("req", 17, agent=2), env.core.flip_pin("srsp", 17, agent=2)]
    port.send_srsp(Msg(OP_SNP_RSP, txn=0x55, addr=0x7B_0000, pending=False))
    port.send_req(Msg(OP_RD_ONCE, txn=0x56, addr=0x7B_0040))
    await env.wait_for(lambda: all(flip["cycle"] is not None for flip in flips), 50, "both flips acted")
    assert flips[0]["cycle"] == flips[1]["cycle"], f"flips acted in cycles {flips[0]['cycle']} and {flips[1]['cycle']}"
    for code in (HFC["REQ_HDR_PAR"], HFC["SRSP_HDR_PAR"]):
        seen = await env.wait_fault(code, start, limit=100)
        assert seen - flips[0]["cycle"] <= FAULT_LIMIT, f"code {code} reported {seen - flips[0]['cycle']} cycles late"
    status = await env.reg("FAULT_STATUS")
    for code in (HFC["REQ_HDR_PAR"], HFC["SRSP_HDR_PAR"]):
        assert status >> code & 1, f"FAULT_STATUS {status:#x} without code {code}"
    await env.wait_for(lambda: len(env.core.ups[2]) > ups and port.up, LINK_LIMIT, "agent 2 back")
    await env.clear_faults()
    await env.finish()


# OUTBOUND CHANNELS WAITING FOR CREDITS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def outbound_waits_for_credits(dut):
    """Snoops queue behind held SNP credits, grants and lock-grants wait together for RSP credits,
    also when the holder of the locks goes down, and read data waits for a single DAT out credit."""
    env = ExtEnv(dut, seed=134, send_stall=0.0, credit_stall=0.0)
    env.ports[1].grants["dato"] = 1
    await env.start()
    quiet_cpus(env)
    cpu1, cpu2 = env.cpu(1), env.cpu(2)

    # Snoops behind held SNP credits
    lines = hot_lines(12, base=0x7C_0000)
    for line in lines:
        count = len(cpu1.completed)
        assert cpu1.request(OP_RD_SHARED, line)
        await completed(env, cpu1, OP_RD_SHARED, line, count)
    port1 = env.ports[1]
    await env.wait_for(lambda: not port1.owed["snp"], 200, "agent 1's SNP credits returned")
    env.core.credit_hold[1].add("snp")
    count = len(cpu2.completed)
    for line in lines:
        assert cpu2.request(OP_GET_OWN, line, new_data=bytes([0x5A]) * LINE_BYTES)
    await env.cycles(200)
    env.core.credit_hold[1].discard("snp")
    for line in lines:
        await completed(env, cpu2, OP_GET_OWN, line, count)

    # Grants and lock-grants behind held RSP credits, sent until the lock unit has answers waiting
    # behind the full queue of agent 1. Agent 2 then drops its link while it holds six locks that
    # agent 1 waits for and waits for one of agent 3, so its removals meet the full queue. Locks of
    # agent 3 sent during the removals wait for the lock unit.
    await env.set_lock_window(WINDOW_PAGE, WINDOW_PAGE)
    held = [env.client(2).lock((WINDOW_PAGE << 12) + LINE_BYTES * number) for number in range(16, 22)]
    await env.wait_for(lambda: all(ticket["grant"] is not None for ticket in held), 300, "agent 2's locks")
    behind = [env.client(1).lock(ticket["line"]) for ticket in held]
    other = (WINDOW_PAGE << 12) + LINE_BYTES * 30
    taken = env.client(3).lock(other)
    await env.wait_for(lambda: taken["grant"] is not None, 300, "agent 3's lock")
    env.client(2).lock(other)
    await env.cycles(40)
    await env.wait_for(lambda: not port1.owed["rsp"], 200, "agent 1's RSP credits returned")
    env.core.credit_hold[1].add("rsp")
    target = hot_lines(1, base=0x7D_0000)[0]
    own = []
    for number in range(12):
        own.append(env.client(1).lock((WINDOW_PAGE << 12) + LINE_BYTES * number))
        assert cpu1.request(OP_GET_OWN, target + LINE_BYTES * number, new_data=bytes([number]) * LINE_BYTES)
        await env.cycles(30)
    assert not port1.home_held["rsp"], "the home still holds RSP credits of agent 1"
    port2 = env.ports[2]
    port2.drop()
    await env.wait_for(lambda: not port2.ack_seen, 9000, "agent 2 acknowledge low")
    stalled = [env.client(3).lock((WINDOW_PAGE << 12) + LINE_BYTES * number) for number in range(40, 43)]
    port2.rejoin(env.cycle + 4)
    await env.cycles(100)
    env.core.credit_hold[1].discard("rsp")
    await env.wait_for(lambda: all(ticket["grant"] is not None for ticket in own + behind), 800,
                       "lock-grants of agent 1")
    for ticket in own + behind:
        env.client(1).unlock(ticket["line"])
    env.client(3).unlock(other)
    await env.wait_for(lambda: all(ticket["grant"] is not None for ticket in stalled), 800,
                       "agent 3's locks sent while the lock unit waited for room")
    for ticket in stalled:
        env.client(3).unlock(ticket["line"])
    await env.wait_for(lambda: port2.up, 9000, "agent 2 link up again")

    # Read data behind one DAT out credit
    count = len(cpu1.completed)
    reads = hot_lines(8, base=0x7E_0000)
    for line in reads:
        assert cpu1.request(OP_RD_ONCE, line)
    for line in reads:
        await completed(env, cpu1, OP_RD_ONCE, line, count)
    await env.finish()


# RANGE REFUSALS OF BOTH CLASSES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def range_refusals_of_both_classes(dut):
    """A read-once of agent 1 and a release of agent 2 outside the served range, sent -3 to 3 cycles
    apart, each give one HFC_RANGE event, also when they are admitted in one cycle."""
    env = ExtEnv(dut, seed=135, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    await env.set_range(0x100, 0x1FF)
    port2 = env.ports[2]
    for number, offset in enumerate(range(-3, 4)):
        line = (0x300 << 12) + LINE_BYTES * number
        since = env.cycle

        def read():
            env.send_refused(1, OP_RD_ONCE, line)

        def release():
            env.core.bypass.append((2, "req"))
            port2.send_req(Msg(OP_RELEASE, txn=0, addr=line))

        first, second = (read, release) if offset >= 0 else (release, read)
        first()
        await env.cycles(abs(offset))
        second()
        await env.wait_for(lambda: not env.core.refused.open, 300, "refused read answered")
        await env.cycles(20)
        codes = env.faults.codes(since)
        assert codes.count(HFC["RANGE"]) == 2, f"offset {offset}: fault events {codes}, two range refusals sent"
        await env.clear_faults()
    await env.set_range(0, 0x0FFF_FFFF)
    await env.finish()


# MEMORY WRITES WITH AW HELD
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_data_ahead_of_held_aw(dut):
    """AWREADY held low for 60 cycles under six write-backs: W beats run ahead of their AW, and
    memory ends with every written line."""
    env = ExtEnv(dut, seed=136, mem_ready_stall=0.0, mem_valid_stall=0.0)
    await env.start()
    quiet_cpus(env)
    cpu1 = env.cpu(1)
    hold = {"aw": False}
    transmit = env.memory.transmit

    def held_transmit(cycle):
        drive = transmit(cycle)
        if hold["aw"]:
            drive["awready"] = 0
        return drive

    env.memory.transmit = held_transmit
    lines = hot_lines(6, base=0x7F_0000)
    for round_number in range(3):
        for line in lines:
            await own_line(env, cpu1, line, data=bytes([round_number * 16 + lines.index(line)]) * LINE_BYTES)
            cpu1.cache[line][2] = True
        hold["aw"] = True
        for line in lines:
            cpu1.write_back(line)
        await env.cycles(60)
        hold["aw"] = False
        await env.wait_for(env.core.idle, 2000, "write-backs acknowledged")
    await env.finish()


# WRITE-ACK BEHIND A REFUSED WRITE-LINE
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_behind_refused_write_line_waiting_for_data(dut):
    """Refused (H11) write-lines of agent 0 whose beats are held back for 120 cycles, each with a CPU
    write-back sent behind it: the write-backs reach memory and the refused ones get error write-acks."""
    env = ExtEnv(dut, seed=137, send_stall=0.0, mem_ready_stall=0.0, mem_valid_stall=0.0, latency=10)
    await env.start()
    quiet_cpus(env)
    bridge, cpu1, port0 = env.bridge, env.cpu(1), env.ports[0]
    lines = hot_lines(6, base=0x7F8_0000)

    def writes_done():
        return not bridge.trackers and not bridge.acks

    bridge.write(lines[0], bytes([1]) * LINE_BYTES, domain=2, ordered=True, bad_beat=1)
    await env.wait_for(writes_done, 2000, "write-line with bad data parity")
    for number, line in enumerate(lines[1:3]):
        await own_line(env, cpu1, line, data=bytes([0x20 + number]) * LINE_BYTES)
        cpu1.cache[line][2] = True
    for number, line in enumerate(lines[1:3]):
        await env.wait_for(lambda: port0.held["dati"] == 32, 200, "agent 0 holding every DAT in credit")
        port0.held["dati"] = 0
        bridge.write(lines[3 + number], bytes([3 + number]) * LINE_BYTES, domain=2, ordered=True)
        await env.wait_for(lambda: not bridge.trackers, 500, "refused write-line sent without its beats")
        await env.cycles(number * 8)
        cpu1.write_back(line)
        await env.cycles(120)
        port0.held["dati"] = 32
        await env.wait_for(lambda: writes_done() and cpu1.idle(), 2000, "both write-lines acknowledged")
    errors = {entry[5]: entry[4] for entry in bridge.ack_log}
    assert [errors.get(line) for line in lines[3:5]] == [True, True], f"write-acks {errors}, H11 refusals expected"
    await env.finish()
