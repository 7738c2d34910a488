import random

import cocotb

from dv.env.hn_sys_env import HnSysEnv

LIMIT_US = 3000
LINES = 840
SKIP = 200  # lines left out at the start of the sustained window
WINDOW_MIN = 600
TARGET = 0.90
LINE_BYTES = 64
BUS_BYTES = 32
# Memory answers 40 cycles after each address at one beat per cycle, and nothing else stalls.
STREAM = dict(latency=40, mem_ready_stall=0.0, mem_valid_stall=0.0, interleave=0.0, credit_stall=0.0,
              send_stall=0.0)

# The link-down bound is the walk's bound, plus for requests outstanding at the drop their snoop and
# memory timeouts, which the test sets to 16 ticks of 16 cycles (one tick more for the prescaler's phase).
WALK_BOUND = 8240
TICK_DIV = 16
TIMEOUT_TICKS = 16
DRAIN_BOUND = 2 * (TIMEOUT_TICKS + 1) * TICK_DIV
REG_SNP_TIMEOUT = 0x020
REG_MEM_TIMEOUT = 0x024
REG_TICK_DIV = 0x028
REG_LINK_STATUS = 0x008
DOWN_AGENT = 3
HFC_STALE = 17  # a release-class message decided after its agent's link went down (H8)


def sustained(done_cycles):
    """Rate from the end of the 200th line to the end of the last, in fractions of 32 bytes per cycle."""
    window = sorted(done_cycles)[SKIP - 1:]
    lines = len(window) - 1
    if lines < WINDOW_MIN:
        raise AssertionError(f"{lines} lines after the first {SKIP}, {WINDOW_MIN} needed")
    span = window[-1] - window[0]
    return lines * LINE_BYTES / span / BUS_BYTES, lines, span


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def full_line_write_rate(dut):
    """Full-line writes of one ID on agent 0, whose W channel must sustain 90% of 32 bytes per cycle."""
    env = HnSysEnv(dut, seed=301, backpressure=0, gaps=0, core_options=STREAM)
    await env.start()
    handles = [env.write(awid=0, addr=0x100_0000 + LINE_BYTES * number, length=2) for number in range(LINES)]
    await env.wait_all(timeout_cycles=40000)
    rate, lines, span = sustained([handle.w_done_cycle for handle in handles])
    whole = LINES * LINE_BYTES / (env.w_last_cycle - env.w_first_cycle + 1) / BUS_BYTES
    dut._log.info("W rate sustained %.3f over %d lines in %d cycles after the first %d, first to last %.3f, "
                  "target %.2f", rate, lines, span, SKIP, whole, TARGET)
    if rate < TARGET:
        env.error(f"sustained W rate {rate:.3f} of 32 bytes per cycle is below {TARGET:.2f}")
    await env.finish_system(check_memory=True)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def full_line_read_rate(dut):
    """Full-line reads of one ID on agent 0, whose R channel must sustain 90% of 32 bytes per cycle."""
    env = HnSysEnv(dut, seed=302, backpressure=0, gaps=0, core_options=STREAM)
    await env.start()
    handles = [env.read(arid=0, addr=0x140_0000 + LINE_BYTES * number, length=2) for number in range(LINES)]
    await env.wait_all(timeout_cycles=40000)
    rate, lines, span = sustained([handle.r_cycles[-1] for handle in handles])
    beats = env.r_beat_cycles
    whole = LINES * LINE_BYTES / (beats[-1] - beats[0] + 1) / BUS_BYTES
    dut._log.info("R rate sustained %.3f over %d lines in %d cycles after the first %d, first to last %.3f, "
                  "target %.2f", rate, lines, span, SKIP, whole, TARGET)
    if rate < TARGET:
        env.error(f"sustained R rate {rate:.3f} of 32 bytes per cycle is below {TARGET:.2f}")
    await env.finish_system()


def answers_between(env, start, end, agents):
    return sum(1 for cycle, agent, channel, _ in env.core.flit_log
               if start <= cycle <= end and agent in agents and channel in ("rsp", "dato"))


def requests_between(env, start, end, agents):
    return sum(1 for cycle, agent, channel, _ in env.core.flit_log
               if start <= cycle <= end and agent in agents and channel == "req")


async def drop_and_time(env, port, bound, what):
    """Drops the agent's link, raises its request again 4 cycles later and times the acknowledge."""
    port.drop()
    await env.wait_for(lambda: not port.up, 20, f"{what}: link down")
    down = port.down_cycle
    await env.wait_for(lambda: not port.ack_seen, 200, f"{what}: acknowledge low")
    port.rejoin(env.core.cycle + 4)
    await env.wait_for(lambda: port.up, 3 * bound, f"{what}: acknowledge high again")
    took = port.up_cycle - down
    others = (0, 1, 2)
    env.log.info("%s: acknowledge high again %d cycles after the link went down (bound %d); during it the other "
                 "agents sent %.2f requests per cycle and got %d answers", what, took, bound,
                 requests_between(env, down, port.up_cycle, others) / max(took, 1),
                 answers_between(env, down, port.up_cycle, others))
    if took > bound:
        env.error(f"{what}: the acknowledge rose {took} cycles after the link went down, bound {bound}")
    if not answers_between(env, down, port.up_cycle, others):
        env.error(f"{what}: the other agents got no answer while the link was down")
    return took


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_down_under_load(dut):
    """Agent 3's link-down to its acknowledge again, with the bridge and CPUs 1 and 2 streaming (HN3)."""
    wide = [0x400_0000 + LINE_BYTES * 37 * index for index in range(512)]
    private = [0x800_0000 + LINE_BYTES * 41 * index for index in range(64)]
    env = HnSysEnv(dut, seed=311, lines=wide, cpu_rate=1.0, backpressure=0, gaps=0,
                   core_options=dict(latency=8, credit_stall=0.0, send_stall=0.0, mem_ready_stall=0.0,
                                     mem_valid_stall=0.0, interleave=0.0))
    env.hn_after_drop_faults = {HFC_STALE}
    for agent in (1, 2):
        env.cpu(agent).max_outstanding = 16
    cpu = env.cpu(DOWN_AGENT)
    cpu.lines = private
    cpu.rate = 0.0
    port = env.port(DOWN_AGENT)
    await env.start()
    await env.hn_reg(REG_TICK_DIV, TICK_DIV, write=True)
    await env.hn_reg(REG_SNP_TIMEOUT, TIMEOUT_TICKS, write=True)
    await env.hn_reg(REG_MEM_TIMEOUT, TIMEOUT_TICKS, write=True)

    rng = random.Random(311)
    bridge_lines = [0x600_0000 + LINE_BYTES * 29 * index for index in range(256)]
    running = [True]

    async def bridge_stream():
        while running[0]:
            if env.outstanding() < 96:
                env.random_write(rng, bridge_lines, (1, 2, 3))
                env.random_read(rng, bridge_lines, (4, 5))
            await env.cycles(2)

    stream = cocotb.start_soon(bridge_stream())
    await env.cycles(600)

    # The walk alone, with nothing of agent 3 outstanding at the drop
    walk = await drop_and_time(env, port, WALK_BOUND, "idle agent 3")
    status = await env.hn_reg(REG_LINK_STATUS)
    if status != 0xF:
        env.error(f"LINK_STATUS {status:#010x} after agent 3 came back, 0x0000000f expected")

    # The walk and the drain, with agent 3 streaming and requests of it outstanding at the drop
    cpu.rate = 1.0
    cpu.max_outstanding = 16
    await env.cycles(400)
    outstanding = len(cpu.outstanding)
    total = await drop_and_time(env, port, WALK_BOUND + DRAIN_BOUND, f"agent 3 with {outstanding} requests open")
    if not outstanding:
        env.error("agent 3 had no request outstanding at its second drop")
    cpu.rate = 0.0
    await env.cycles(300)
    running[0] = False
    await stream
    dut._log.info("link-down to acknowledge: walk alone %d cycles, with drain %d cycles (bounds %d and %d)",
                  walk, total, WALK_BOUND, WALK_BOUND + DRAIN_BOUND)
    await env.finish_system()
