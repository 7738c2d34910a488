import random

import cocotb

from dv.env.hn_ext import HFC, REG, TRK_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import quiet_cpus, wide_lines
from dv.env.hn_sweep import Lines, Sweep, SweepEnv, check_sweep, until
from dv.model.hn_flit import LINE_BYTES, OP_RD_ONCE

LIMIT_US = 600
CPUS = (1, 2, 3)
WR_CAP_BASE = 0x140
CAP_MAX = 32
FLIT_BITS = 256
SRSP_CREDIT_LAG = 4  # cycles from a snoop response on the pins to its credit

# A payload and a parity bit of an SRSP flit, and of a DAT in beat's header
SRSP_BITS = (3, FLIT_BITS + 9)
DATI_HEADER_BITS = (288 + 1, 288 + 16)


# CREDITS OF A FLIT DROPPED FOR ITS HEADER
class CreditLog:
    """Cycles of one agent's credit pulses of one pool, as the agent counts them while its link is up."""

    def __init__(self, env, agent, pool):
        self.port = env.ports[agent]
        self.pool = pool
        self.pulses = []
        self.receive = self.port.receive
        self.port.receive = self._counted

    def _counted(self, now, pins):
        before = self.port.pulses[self.pool]
        self.receive(now, pins)
        if self.port.pulses[self.pool] > before:
            self.pulses.append(now)

    def stop(self):
        self.port.receive = self.receive


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def no_credit_for_a_dropped_header(dut):
    """An SRSP flit or a DAT in beat with one header bit flipped returns no credit before its link goes down."""
    env = SweepEnv(dut, seed=171, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x1A0_0000)
    plan = [("srsp", "srsp", bit, HFC["SRSP_HDR_PAR"]) for bit in SRSP_BITS]
    plan += [("dati", "dati", bit, HFC["DATI_HDR_PAR"]) for bit in DATI_HEADER_BITS]
    wrong = []
    for agent in CPUS:
        # A good response first, whose credit comes back
        await sweep.ready(agent)
        prepare, fire = sweep.stimulus("srsp", agent)
        await prepare()
        log = CreditLog(env, agent, "srsp")
        since = env.cycle
        await fire()

        def sent():
            return [at for at, a, channel, _ in env.core.flit_log if a == agent and channel == "srsp" and at >= since]

        assert await until(env, sent, 400), f"agent {agent} sent no snoop response"
        await env.cycles(2 * SRSP_CREDIT_LAG)
        log.stop()
        if log.pulses != [sent()[0] + SRSP_CREDIT_LAG]:
            wrong.append(f"good SRSP of agent {agent} on the pins at {sent()[0]}: credit pulses at {log.pulses}")
        for channel, pool, bit, code in plan:
            await sweep.ready(agent)
            prepare, fire = sweep.stimulus(channel, agent)
            await prepare()
            log = CreditLog(env, agent, pool)
            ups = len(env.core.ups[agent])
            cycle = await sweep.flip(channel, agent, bit, code, agent, sweep.pin(channel, bit, agent), fire,
                                     down=True, fatal=True)
            log.stop()
            if cycle is None:
                continue
            # Pulses after the link came back are the fresh grants of the new link
            back = env.core.ups[agent][ups] if len(env.core.ups[agent]) > ups else None
            late = [at - cycle for at in log.pulses if at >= cycle and (back is None or at < back)]
            if late:
                wrong.append(f"{channel} bit {bit} agent {agent}: {pool} credit pulses {late} cycles after the flit")
    check_sweep(dut, env, sweep)
    assert not wrong, "SRSP and DAT in credits:\n" + "\n".join(wrong)
    await env.finish()


# A FAULT_STATUS CLEAR AROUND THE FAULT'S EVENT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def status_clear_around_the_event(dut):
    """A write of 1 to the stale bit with its access phase from 8 cycles before the event to 3 after.

    The bit is set at the edge that ends the cycle before the event, and a clear takes effect at the
    edge that ends its access phase, unless the fault recurs in that cycle. So a clear up to the
    cycle before the event leaves the bit set, and a later one clears it. fault_irq_o rises with the
    event and falls 2 cycles after a clearing write's access phase.
    """
    env = ExtEnv(dut, seed=173, send_stall=0.0, credit_stall=0.0)
    await env.start()
    quiet_cpus(env)
    bridge = env.bridge
    lines = Lines(0x7C_0000)
    stale = HFC["STALE"]
    bit = 1 << stale

    async def trial(lead):
        """The clear is queued lead cycles after the stale release (before it when negative)."""
        since = env.cycle
        if lead < 0:
            record = env.core.apb(REG["FAULT_STATUS"], bit, True)
            await env.cycles(-lead)
            bridge.send_raw_release(lines.take())
        else:
            bridge.send_raw_release(lines.take())
            await env.cycles(lead)
            record = env.core.apb(REG["FAULT_STATUS"], bit, True)
        seen = await env.wait_fault(stale, since)
        await env.wait_for(lambda: record["done"], 40, "the clearing write")
        assert not record["slverr"], "the clearing write answered with PSLVERR"
        await env.cycles(6)
        status = await env.reg("FAULT_STATUS")
        irq = [(cycle, value) for cycle, value in env.faults.levels["fault_irq_o"] if cycle >= since]
        await env.clear_faults()
        await env.cycles(4)
        return record["cycle"] - seen, seen, record["cycle"], status, irq

    # The lead moves the clear by one cycle per trial, and each trial is sorted by where it landed
    results = {}
    for lead in range(-24, 24):
        offset, seen, access, status, irq = await trial(lead)
        results.setdefault(offset, (seen, access, status, irq))
        if all(step in results for step in range(-8, 4)):
            break
    missing = [step for step in range(-8, 4) if step not in results]
    assert not missing, f"no clear landed at {missing} cycles from the event"
    wrong = []
    for step in range(-8, 4):
        seen, access, status, irq = results[step]
        kept = step <= -1
        if bool(status & bit) != kept:
            wrong.append(f"clear {step:+d} cycles from the event: FAULT_STATUS {status:#x}, bit {stale} "
                         f"expected {int(kept)}")
        expected = [(seen, 1)] if kept else [(seen, 1), (access + 2, 0)]
        if irq != expected:
            wrong.append(f"clear {step:+d} cycles from the event at {seen}: fault_irq_o changes {irq}, "
                         f"expected {expected}")
    assert not wrong, "\n".join(wrong)
    await env.finish()


# CAPS LOWERED UNDER TRAFFIC
@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def tracker_cap_lowered_under_reads(dut):
    """Three CPUs stream read-onces while agent 1's TRK_CAP is written to 0 to 4 and back to 32, 40 times."""
    env = ExtEnv(dut, seed=175, latency=60, mem_valid_stall=0.0, mem_ready_stall=0.0, send_stall=0.0,
                 credit_stall=0.0)
    await env.start()
    quiet_cpus(env)
    rng = random.Random(175)
    lines = iter(range(0x200_0000, 0x400_0000, LINE_BYTES))
    for a in CPUS:
        env.cpu(a).max_outstanding = CAP_MAX

    def feed():
        for a in CPUS:
            cpu = env.cpu(a)
            while len(cpu.outstanding) < 16:
                if not cpu.request(OP_RD_ONCE, next(lines)):
                    break

    async def run(cycles):
        for _ in range(cycles):
            feed()
            await env.step()

    await run(200)
    for _ in range(40):
        await env.write(TRK_CAP_BASE + 4 * 1, rng.randrange(5))
        await run(rng.randrange(2, 40))
        await env.write(TRK_CAP_BASE + 4 * 1, CAP_MAX)
        await run(rng.randrange(2, 40))
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US * 4, timeout_unit="us")
async def write_cap_changed_under_traffic(dut):
    """Random coherent traffic of every agent, memory answering in 50 to 150 cycles, and agent 2's WR_CAP
    written to 1 to 8, and at times back to 32, every 50 to 300 cycles."""
    lines = wide_lines(200)
    env = ExtEnv(dut, seed=177, lines=lines, cpu_rate=0.3)
    await env.start()
    env.bridge.lines = list(lines)
    env.bridge.rate = 0.2
    rng = random.Random(177)
    for _ in range(30):
        value = CAP_MAX if rng.random() < 0.25 else rng.randrange(1, 9)
        await env.write(WR_CAP_BASE + 4 * 2, value)
        for _ in range(rng.randrange(50, 300)):
            env.memory.latency = rng.randrange(50, 151)
            await env.step()
    await env.write(WR_CAP_BASE + 4 * 2, CAP_MAX)
    await env.finish()
