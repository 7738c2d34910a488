import random

import cocotb

from dv.env.env_x4 import DATA_BYTES, PORTS, X4Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 1500
FULL = (1 << DATA_BYTES) - 1
BEATS_PER_LINE = bm.LINE_BYTES // DATA_BYTES
MODES = (bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED)
MODE_NAMES = {bm.DMODE_PER_ID: "per-ID", bm.DMODE_PER_PORT: "per-port", bm.DMODE_RELAXED: "relaxed"}


def base_of(port):
    return 0x100_0000 * (port + 1)


async def set_modes(env, modes):
    for port, mode in enumerate(modes):
        await env.set_dmode(mode, apply=False, port=port)
    await env.apply()


def cpu_traffic(env, rng, cpus, shared, count, last):
    """CPU stores to their own 8 bytes of the upper half of shared lines, loads and write-backs."""
    for _ in range(count):
        cpu = rng.choice(cpus)
        draw = rng.random()
        line = rng.choice(shared)
        if draw < 0.5:
            data = env.random_bytes(8)
            cpu.write(line + 32 + 8 * (cpu.agent - 1), data)
            last[(line, cpu.agent)] = data
        elif draw < 0.8:
            cpu.read(line)
        else:
            cpu.writeback(line)


def dma_traffic(env, rng, shared, count, phase):
    """Writes to the lower half of shared lines from every port, private bursts and reads."""
    for _ in range(count):
        port = rng.randrange(PORTS)
        draw = rng.random()
        awid = rng.randrange(16)
        if draw < 0.35:
            env.write(awid=awid, addr=rng.choice(shared), length=2, strobes=[FULL, FULL],
                      port=port)
        elif draw < 0.7:
            base = base_of(port) + 0x10_0000 * phase + 0x1000 * (awid % 8)
            shape = random_burst(env.rng, base, 0x1000, max_length=12)
            env.write(awid=awid, strobes=random_strobes(env.rng, shape["length"]), port=port,
                      **shape)
        elif draw < 0.85:
            env.read(arid=awid, addr=rng.choice(shared), length=BEATS_PER_LINE, port=port)
        else:
            env.read(arid=awid, port=port,
                     **random_burst(env.rng, base_of(port) + 0x80_0000, 0x4000, max_length=8))


def producer_rounds(env, rng, consumers, modes, phase):
    """On every ordered port a buffer then a flag; a CPU polls the flag and reads the buffer."""
    rounds = []
    for port, mode in enumerate(modes):
        if mode == bm.DMODE_RELAXED:
            continue
        buffer = base_of(port) + 0x40_0000 + 0x2000 * phase
        flag = buffer + 0x1000
        mark = 0x10 * phase + port + 1
        payload = env.random_bytes(4 * bm.LINE_BYTES)
        cpu = consumers[port]
        env.home.write_line(flag, bytes(64))

        # The consumer caches the old buffer first, so the producer's writes must snoop it
        cpu.read(buffer)
        cpu.poll(flag, lambda data, mark=mark: data[0] == mark)
        reads = [cpu.read(buffer + 64 * line) for line in range(4)]
        rounds.append((port, payload, reads))

        # Per-port strict orders across IDs, so there the flag takes another ID
        awid = rng.randrange(8)
        flag_id = awid + 8 if mode == bm.DMODE_PER_PORT else awid
        env.write(awid=awid, addr=buffer, length=4 * BEATS_PER_LINE, data=payload, port=port)
        env.write(awid=flag_id, addr=flag, length=1, size=0, data=bytes([mark]), port=port)
    return rounds


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def invariants_with_cpus_in_every_mode(dut):
    """Four CPUs share lines with DMA on every port while each port runs each domain mode in turn.

    The write checkers run throughout: domain order at the home, no B before its lines are
    visible, and every line applied once with no ownership left at idle. Consumer CPUs check
    that a flag is never seen ahead of its buffer.
    """
    env = X4Env(dut, seed=501, backpressure=0.3, gaps=0.2,
                home_options=dict(jitter=30, crd_stall=0.1))
    await env.start()
    rng = random.Random(501)
    cpus = [env.add_cpu(agent) for agent in (1, 2, 3, 4)]
    consumers = [env.add_cpu(agent) for agent in (5, 6, 7, 8)]
    shared = [0x4C_0000 + 64 * line for line in range(12)]
    env.shared_lines = set(shared)
    last = {}

    for phase in range(len(MODES)):
        modes = [MODES[(port + phase) % len(MODES)] for port in range(PORTS)]
        await set_modes(env, modes)
        dut._log.info("phase %d: modes %s", phase, [MODE_NAMES[mode] for mode in modes])
        cpu_traffic(env, rng, cpus, shared, 50, last)
        rounds = producer_rounds(env, rng, consumers, modes, phase)
        dma_traffic(env, rng, shared, 90, phase)
        await env.wait_all(timeout_cycles=60000)
        await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus + consumers), 40000,
                                  "CPU programs")
        for port, payload, reads in rounds:
            seen = b"".join(op.result[:64] for op in reads)
            if seen != payload:
                env.error(f"phase {phase} port {port} ({MODE_NAMES[modes[port]]}): a CPU read a "
                          f"stale buffer after seeing the flag")
        env.check_memory()

    for cpu in cpus:
        for line in shared:
            cpu.writeback(line)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU write-backs")
    await env.fabric.wait_idle()
    for (line, agent), data in sorted(last.items()):
        offset = 32 + 8 * (agent - 1)
        if env.home.read_line(line)[offset:offset + 8] != data:
            env.error(f"line {line:#x}: bytes of CPU {agent} lost at the home")
    summary = env.checkers.summary()
    dut._log.info("write checkers: %s, home stats %s, %d read pieces saw a write land after their "
                  "AR", summary, env.home.stats, env.races_seen)
    if summary["applied"] == 0:
        env.error("the write checkers matched no write-line")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def same_lines_from_every_port(dut):
    """Every port and two CPUs write the same few lines, one port per domain mode and one per-ID.

    Each write's bytes must reach the home whole, and the domain order of each port holds even
    though the ports interleave on the same lines.
    """
    env = X4Env(dut, seed=502, backpressure=0.2, gaps=0.1, home_options=dict(jitter=20))
    await env.start()
    rng = random.Random(502)
    modes = [bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED, bm.DMODE_PER_ID]
    await set_modes(env, modes)
    cpus = [env.add_cpu(agent) for agent in (11, 12)]
    shared = [0x4D_0000 + 64 * line for line in range(4)]
    env.shared_lines = set(shared)
    last = {}

    for _ in range(40):
        cpu = rng.choice(cpus)
        line = rng.choice(shared)
        data = env.random_bytes(8)
        cpu.write(line + 48 + 8 * (cpu.agent - 11), data)
        last[(line, cpu.agent)] = data
    for number in range(160):
        port = number % PORTS
        line = rng.choice(shared)
        offset = rng.choice((0, 16, 32))
        env.write(awid=rng.randrange(4), addr=line + offset, length=1, strobes=[FULL], port=port)
    await env.wait_all(timeout_cycles=60000)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 40000, "CPU programs")
    for cpu in cpus:
        for line in shared:
            cpu.writeback(line)
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 5000, "CPU write-backs")
    await env.fabric.wait_idle()
    for (line, agent), data in sorted(last.items()):
        offset = 48 + 8 * (agent - 11)
        if env.home.read_line(line)[offset:offset + 8] != data:
            env.error(f"line {line:#x}: bytes of CPU {agent} lost at the home")
    dut._log.info("write checkers: %s", env.checkers.summary())
    await env.finish()
