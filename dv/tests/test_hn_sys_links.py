import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env import hn_scenarios as scenarios
from dv.env.hn_sys_env import HnSysEnv
from dv.model import bridge as bm
from dv.model.hn_flit import OP_RD_UNIQUE

LIMIT_US = 3000
BASE = 0x24_0000
IDS = (1, 2, 3, 6)
FORCED_END_FAULTS = {19, 20, 21, 23, 24}  # timeouts, protocol and lost link after a forced end
FIRST_ACCESS_LINE = 0x25_0000
# A release-class message decided after its agent's link went down is stale and logged (H8).
HFC_STALE = 17


def lines_at(base, count):
    return [base + 64 * index for index in range(count)]


async def traffic(env, rng, lines, bursts, max_gap=5):
    for number in range(bursts):
        env.random_write(rng, lines, IDS)
        if number % 3 == 0:
            env.random_read(rng, lines, IDS)
        await env.cycles(rng.randrange(max_gap))


async def check_no_bridge_ownership(env, lines, what):
    """The bridge, quiet in its safe state, owns nothing: a CPU's read-unique of each line snoops it never."""
    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"{what}: the model still records the bridge as owner of {[hex(line) for line in owned[:6]]}")
    cpus = [env.cpu(agent) for agent in (1, 2, 3)]
    rates = [cpu.rate for cpu in cpus]
    for cpu in cpus:
        cpu.rate = 0.0
    await env.wait_for(env.core.idle, 6000, f"{what}: CPUs idle")
    env.core.write_back_all()
    await env.wait_for(env.core.idle, 6000, f"{what}: CPU write-backs done")
    since = env.core.cycle
    for line in lines:
        count = len(cpus[0].completed)
        assert cpus[0].request(OP_RD_UNIQUE, line)
        await scenarios.completed(env, cpus[0], OP_RD_UNIQUE, line, count)
    snooped = [hex(line) for line in lines if any(agent == 0 for _, agent in env.core.snoops_of(line, since))]
    if snooped:
        env.error(f"{what}: the home snooped the bridge for {snooped}, so it still recorded it as owner")
    for cpu, rate in zip(cpus, rates):
        cpu.rate = rate


async def first_bridge_access(env, line):
    """An AXI write and read presented in the first cycle after the bridge's link is up again."""
    await env.wait_for(lambda: env.fabric.link.up, 20000, "the bridge's link up again")
    up = env.fabric.now()
    write = env.write(awid=9, addr=line, length=2)
    read = env.read(arid=9, addr=line + 64, length=2)
    await write.wait()
    await read.wait()
    if write.bresp != bm.OKAY or read.rresp != [bm.OKAY, bm.OKAY]:
        env.error(f"access after the link came back at cycle {up}: BRESP {write.bresp}, RRESP {read.rresp}")
    first = [cycle for cycle, agent, channel, _ in env.core.flit_log if agent == 0 and channel == "req" and cycle >= up]
    env.log.info("link up at cycle %d, first AW at %s, first request of the bridge at %s", up, write.aw_cycle,
                 first[0] if first else None)
    return write, read


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_under_traffic(dut):
    """CMD.flush while the bridge and three CPUs share lines, then the safe state with no ownership left, and resume."""
    lines = lines_at(BASE, 12)
    env = HnSysEnv(dut, seed=201, lines=lines, cpu_rate=0.25)
    await env.start()
    rng = random.Random(201)
    await traffic(env, rng, lines, 80)
    took = await env.flush()
    await env.wait_all()
    state = await env.reg_read(bm.REG_STATE)
    dut._log.info("flush under traffic: safe after %d cycles, STATE %#x", took, state)
    if (state >> 3) & 1:
        env.error(f"STATE {state:#x}: a forced end with a home that answers every request")
    await env.wait_for(lambda: env.home.idle(0), 4000, "the home idle toward the bridge")
    await check_no_bridge_ownership(env, lines, "after the flush")
    await env.check_failed_domains(clear=True)
    await env.resume()
    await traffic(env, rng, lines, 60)
    await env.finish_system()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bridge_drops_its_link(dut):
    """The bridge drops its link twice under traffic, after a flush ended by force and then in its own reset."""
    lines = lines_at(BASE + 0x1000, 12)
    env = HnSysEnv(dut, seed=202, lines=lines, cpu_rate=0.25)
    env.allowed_faults |= FORCED_END_FAULTS
    env.hn_after_drop_faults = {HFC_STALE}
    env.checkers.strict_seq = False
    await env.start()
    rng = random.Random(202)

    # A flush limit of zero ends everything outstanding at once, so the bridge cycles its link.
    await env.reg_write(bm.REG_FLUSH_LIMIT, 0)
    await traffic(env, rng, lines, 60, max_gap=2)
    drops = len([event for event in env.core.agents[0].link_events if not event[1]])
    await env.flush()
    await env.wait_all()
    await env.wait_for(lambda: len([e for e in env.core.agents[0].link_events if not e[1]]) > drops, 4000,
                       "the bridge's own drop after the forced end")
    await env.wait_for(lambda: env.fabric.link.up, 20000, "the link after the forced end")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x}: no forced end after a flush with a limit of zero under traffic")
    await env.wait_for(lambda: env.home.idle(0), 4000, "the home idle toward the bridge")
    await check_no_bridge_ownership(env, lines, "after the bridge's link cycle")

    # Its reset drops the link again while the CPUs keep running
    await traffic(env, rng, lines, 20)
    await env.reset(cycles=6, link_up=False)
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    await first_bridge_access(env, FIRST_ACCESS_LINE)
    await traffic(env, rng, lines, 40)
    await env.finish_system(check_status=False)
    up_times = [cycle for cycle, up in env.core.agents[0].link_events if up]
    dut._log.info("bridge link up at cycles %s", up_times)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpu_drops_its_link(dut):
    """CPU 2 drops its link while the bridge writes its lines, and its first read goes on its first credit."""
    lines = lines_at(BASE + 0x2000, 12)
    env = HnSysEnv(dut, seed=203, lines=lines, cpu_rate=0.3)
    env.hn_after_drop_faults = {HFC_STALE}
    await env.start()
    rng = random.Random(203)
    writer = cocotb.start_soon(traffic(env, rng, lines, 200, max_gap=4))
    await env.cycles(300)
    port = env.port(2)
    port.drop()
    await env.wait_for(lambda: not port.ack_seen, 12000, "agent 2 acknowledge low")
    await env.cycles(6)
    await scenarios.first_access(env, 2, lines[3], rejoin=True)
    await writer
    await env.finish_system()
    dut._log.info("agent 2 link events: up %d, lost %d", port.counts["up"], port.counts["lost"])
    await RisingEdge(dut.clk)
