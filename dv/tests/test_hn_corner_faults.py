import os
import pathlib
import random
import re

import cocotb

from dv.env.hn_core import FLIT_BITS
from dv.env.hn_ext import HFC, REG, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import completed, quiet_cpus, wide_lines
from dv.model.hn_flit import LINE_BYTES, OP_GET_OWN, OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE, OP_RELEASE, OP_WR_ACK, Msg

LIMIT_US = 300
WR_CAP_BASE = 0x140
CAP_RESET = 32
LINK_LIMIT = 9000  # walk bound of 8,240 cycles plus the turn of the agent's requests
DROP_LIMIT = 40  # cycles from the fault event to the acknowledge falling
DATI_HPAR_BIT = 256 + 32 + 16  # first header parity bit of a DAT in beat, after data, data parity and header
CALM = {"credit_stall": 0.0, "send_stall": 0.0, "mem_ready_stall": 0.0, "mem_valid_stall": 0.0, "interleave": 0.0}
CLEAR_OFFSETS = range(-3, 3)  # access phase of the clear against the fault's event cycle
STREAM_DEPTH = 8  # read-onces each agent keeps outstanding
ASSERTION_LINE = re.compile(r"^ERROR: |%Error: .*Assertion")  # the two simulators' messages
WR_CAP_CYCLES = 30000  # about 130 cap writes at the report's intervals


class CreditPins:
    """Credit pulses toward one agent as its port sees them, per cycle and pool."""

    def __init__(self, port):
        self.pulses = []  # (cycle, pool)
        receive = port.receive

        def watched(now, pins):
            for pool in ("srsp_crd", "dati_crd", "req_crd"):
                if pins.get(pool):
                    self.pulses.append((now, pool))
            receive(now, pins)

        port.receive = watched

    def between(self, pool, first, last):
        return [cycle for cycle, seen in self.pulses if seen == pool and first <= cycle < last]


async def dropped_flit(env, agent, flip, code):
    """Waits for the flip, its fault and the link-down and -up; returns the flit's, the event's and the drop's cycle."""
    lost = len(env.core.downs[agent])
    ups = len(env.core.ups[agent])
    await env.wait_for(lambda: flip["cycle"] is not None, 2000, "the flipped flit")
    seen = await env.wait_fault(code, flip["cycle"])
    await env.wait_for(lambda: len(env.core.downs[agent]) > lost, DROP_LIMIT, f"agent {agent}'s link down")
    down = env.core.downs[agent][lost][0]
    first = await env.reg("FAULT_FIRST")
    assert first & 0x8000_FFFF == 0x8000_0000 | agent << 8 | code, \
        f"FAULT_FIRST {first:#x}, expected code {code} with index {agent}"
    await env.wait_for(lambda: len(env.core.ups[agent]) > ups and env.ports[agent].up, LINK_LIMIT,
                       f"agent {agent} back up")
    return flip["cycle"], seen, down


# CREDITS OF DROPPED FLITS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def srsp_header_parity_no_credit(dut):
    """A snoop response dropped for its header parity returns no SRSP credit before the link goes down."""
    env = ExtEnv(dut, seed=601, **CALM)
    await env.start()
    quiet_cpus(env)
    sharer, asker = 1, 2
    pins = CreditPins(env.ports[sharer])
    line = 0x61_0000
    count = len(env.cpu(sharer).completed)
    assert env.cpu(sharer).request(OP_RD_SHARED, line)
    await completed(env, env.cpu(sharer), OP_RD_SHARED, line, count)
    await env.cycles(20)
    flip = env.core.flip_pin("srsp", FLIT_BITS, agent=sharer)
    count = len(env.cpu(asker).completed)
    assert env.cpu(asker).request(OP_GET_OWN, line, new_data=bytes([0x42]) * LINE_BYTES)
    sent, seen, down = await dropped_flit(env, sharer, flip, HFC["SRSP_HDR_PAR"])
    early = pins.between("srsp_crd", sent, down)
    dut._log.info("SRSP flit with a flipped parity bit at %d, HFC_SRSP_HDR_PAR at %d, acknowledge low at %d, "
                  "SRSP credit pulses in between at %s", sent, seen, down, early)
    assert not early, f"SRSP credit at {early} for the snoop response dropped at {sent} (acknowledge low at {down})"
    await completed(env, env.cpu(asker), OP_GET_OWN, line, count)
    await env.clear_faults()
    await env.finish()


async def dati_dropped(dut, seed, lone):
    env = ExtEnv(dut, seed=seed, **CALM)
    await env.start()
    quiet_cpus(env)
    writer = 2
    cpu = env.cpu(writer)
    pins = CreditPins(env.ports[writer])
    line = 0x62_0000
    count = len(cpu.completed)
    assert cpu.request(OP_RD_UNIQUE, line)
    await completed(env, cpu, OP_RD_UNIQUE, line, count)
    await env.cycles(20)
    flip = env.core.flip_pin("dati", DATI_HPAR_BIT, agent=writer)
    if lone:
        # One beat and nothing else, which no write-line could ever pair
        env.ports[writer].dati_q.append((0x55, 0, 0x1234_5678, False))
    else:
        cpu.write_back(line)
    sent, seen, down = await dropped_flit(env, writer, flip, HFC["DATI_HDR_PAR"])
    early = pins.between("dati_crd", sent, down)
    dut._log.info("DAT in beat with a flipped header parity bit at %d, HFC_DATI_HDR_PAR at %d, acknowledge low at "
                  "%d, DAT in credit pulses in between at %s", sent, seen, down, early)
    # The write-line's other beat cannot be paired either, so no beat of the agent earns a credit.
    assert not early, f"DAT in credit at {early} for the beat dropped at {sent} (acknowledge low at {down}), with " \
                      f"no other beat of the agent applied"
    await env.clear_faults()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dati_header_parity_no_credit(dut):
    """A write-line's beat dropped for its header parity returns no DAT in credit before the link goes down."""
    await dati_dropped(dut, 602, False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def lone_beat_header_parity_no_credit(dut):
    """A lone DAT in beat dropped for its header parity returns no DAT in credit before the link goes down."""
    await dati_dropped(dut, 606, True)


# FAULT_STATUS CLEAR AGAINST THE FAULT'S EVENT
async def stale_release(env, agent, line, apb_at, send_at):
    """Sends a stale release and a clear of its status bit at the given cycles from now.

    Returns the cycle of the HFC_STALE event, the clear's access phase and the bit read afterwards.
    """
    base = env.cycle
    bit = 1 << HFC["STALE"]
    record = None
    for _ in range(max(apb_at, send_at) + 1):
        if env.cycle - base == send_at:
            env.ports[agent].send_req(Msg(OP_RELEASE, txn=0, addr=line))
        if env.cycle - base == apb_at:
            record = env.core.apb(REG["FAULT_STATUS"], bit, True)
        await env.step()
    await env.wait_for(lambda: record["done"], 40, "the FAULT_STATUS clear")
    event = await env.wait_fault(HFC["STALE"], base)
    await env.cycles(4)
    status = await env.reg("FAULT_STATUS")
    assert not record["slverr"], "FAULT_STATUS write answered with PSLVERR"
    return event, record["cycle"], bool(status & bit)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fault_status_clear_at_event(dut):
    """A clear of HFC_STALE in the cycle before its event keeps the bit; one in the event's cycle clears it."""
    env = ExtEnv(dut, seed=603, **CALM)
    await env.start()
    quiet_cpus(env)
    agent = 1
    lines = iter(0x63_0000 + LINE_BYTES * 3 * number for number in range(64))
    await env.clear_faults()

    # Probe: release sent at 0, clear queued late enough to land after the event
    since = env.cycle
    event, access, _ = await stale_release(env, agent, next(lines), 60, 0)
    flit = env.core.flits("req", agent=agent, op=OP_RELEASE, since=since)[0][0]
    to_event = event - since  # from the send to the event
    to_access = access - (since + 60)  # from queueing the access to its access phase
    dut._log.info("stale release on the pins %d cycles after it was queued, event %d cycles after that; access "
                  "phase %d cycles after queueing", flit - since, event - flit, to_access)
    await env.clear_faults()

    results = []
    for offset in CLEAR_OFFSETS:
        apb_at = to_event + offset - to_access
        shift = max(0, -apb_at)
        event, access, kept = await stale_release(env, agent, next(lines), apb_at + shift, shift)
        seen = access - event
        results.append((offset, seen, kept))
        await env.clear_faults()
        assert not await env.reg("FAULT_STATUS"), "FAULT_STATUS not cleared between steps"
    dut._log.info("clear access phase against the event (aimed, seen, bit kept): %s", results)
    reached = {seen for _, seen, _ in results}
    assert {-2, -1, 0, 1} <= reached, f"the sweep reached offsets {sorted(reached)}, not -2 to 1"
    wrong = [(seen, kept) for _, seen, kept in results if kept != (seen <= -1)]
    assert not wrong, f"FAULT_STATUS bit {HFC['STALE']} after a clear at these offsets from the event (offset, " \
                      f"bit kept): {wrong}; a clear up to E - 1 keeps it and one from E on clears it"
    await env.finish()


# CAPS WRITTEN UNDER TRAFFIC
def assertion_errors():
    """Assertion messages in the simulator's log so far.

    A failed assertion also gives the simulator a failing exit status, which fails the module. Reading
    the log as well names the test in which it fired.
    """
    folder = os.environ.get("CKB_TB_OUT")
    if not folder:
        return []
    path = pathlib.Path(folder) / "sim.log"
    if not path.exists():
        return []
    text = path.read_text(errors="replace")
    return [line for line in text.splitlines() if ASSERTION_LINE.search(line)]


def read_stream(env, agents, lines):
    """Keeps STREAM_DEPTH read-onces of fresh lines outstanding on each agent."""
    pool = iter(lines)

    def tick():
        for a in agents:
            if a == 0:
                while len(env.bridge.reads) < STREAM_DEPTH and env.bridge.read_once(next(pool)) is not None:
                    pass
            else:
                cpu = env.cpu(a)
                while len(cpu.outstanding) < STREAM_DEPTH and cpu.request(OP_RD_ONCE, next(pool)):
                    pass

    return tick


def write_ack_since(env, agent, mark):
    return any(a == agent and channel == "rsp" and what.op == OP_WR_ACK
               for _, a, channel, what in env.core.flit_log[mark:])


async def run_with(env, cycles, tick):
    for _ in range(cycles):
        tick()
        await env.step()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def trk_cap_lowered_under_reads(dut):
    """TRK_CAP of one agent written to 0 to 4 and back to 32 while every agent streams read-onces."""
    env = ExtEnv(dut, seed=604)
    await env.start()
    quiet_cpus(env)
    errors = assertion_errors()
    rng = random.Random(604)
    agent = 1
    tick = read_stream(env, range(4), iter(wide_lines(20000)))
    address = TRK_CAP_BASE + 4 * agent
    for number in range(40):
        await env.write(address, number % 5)
        await run_with(env, rng.randrange(5, 60), tick)
        await env.write(address, CAP_RESET)
        await run_with(env, rng.randrange(5, 60), tick)
    reads = env.model.stats["reads"]
    dut._log.info("40 cap writes under read-once streams, %d reads answered", reads)
    assert await env.read(address) == CAP_RESET
    await env.finish()
    fired = assertion_errors()[len(errors):]
    assert not fired, f"{len(fired)} assertions fired in the simulator, first: {fired[:3]}"


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def wr_cap_lowered_under_traffic(dut):
    """WR_CAP of the bridge set to 1 to 8, sometimes back to 32, under random coherent traffic of four agents."""
    hot = [0x65_0000 + LINE_BYTES * n for n in range(24)]
    env = ExtEnv(dut, seed=605, cpu_rate=0.15, lines=hot)
    await env.start()
    errors = assertion_errors()
    env.bridge.lines = hot + [0x66_0000 + LINE_BYTES * n for n in range(64)]
    env.bridge.rate = 0.4
    rng = random.Random(605)
    agent = 0
    address = WR_CAP_BASE + 4 * agent

    def tick():
        env.memory.latency = rng.randrange(50, 151)

    # Each write lands a few cycles after one of the agent's write-acks, when a write-line that waited for
    # a write entry is admitted.
    writes = 0
    while env.cycle < WR_CAP_CYCLES:
        await run_with(env, rng.randrange(50, 301), tick)
        mark, since = len(env.core.flit_log), env.cycle
        while not write_ack_since(env, agent, mark) and env.cycle < since + 300:
            await run_with(env, 1, tick)
        await run_with(env, rng.randrange(0, 4), tick)
        await env.write(address, CAP_RESET if rng.random() < 0.2 else rng.randrange(1, 9))
        writes += 1
    await env.write(address, CAP_RESET)
    stats = env.model.stats
    dut._log.info("%d WR_CAP writes under random traffic: %d write-acks, %d grants, %d reads", writes, stats["acks"],
                  stats["grants"], stats["reads"])
    await env.finish()
    fired = assertion_errors()[len(errors):]
    assert not fired, f"{len(fired)} assertions fired in the simulator, first: {fired[:3]}"
