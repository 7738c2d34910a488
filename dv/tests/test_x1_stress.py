import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env, random_burst, random_strobes
from dv.model import bridge as bm

LIMIT_US = 800


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def backpressure_on_every_channel(dut):
    env = X1Env(dut, seed=51, backpressure=0.7, gaps=0.5, home_options=dict(crd_stall=0.3))
    await env.start()
    rng = random.Random(51)
    for _ in range(120):
        if rng.random() < 0.6:
            awid = rng.randrange(16)
            shape = random_burst(rng, 0x10_0000 + 0x2000 * awid, 0x2000)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
        else:
            env.read(arid=rng.randrange(64), **random_burst(rng, 0x80_0000, 0x4000, max_length=24))
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpu_sees_buffer_before_flag(dut):
    env = X1Env(dut, seed=52)
    await env.start()
    rng = random.Random(52)
    consumers = [env.add_cpu(agent) for agent in (1, 2, 3)]
    rounds = []
    for number in range(6):
        buffer = 0x20_0000 + 0x2000 * number
        flag = buffer + 0x1000
        payload = env.random_bytes(256)
        cpu = consumers[number % len(consumers)]
        env.home.write_line(flag, bytes(64))

        # The consumer caches the old buffer first, so the producer's writes must snoop it
        cpu.read(buffer)
        cpu.poll(flag, lambda data, mark=number + 1: data[0] == mark)
        reads = [cpu.read(buffer + 64 * line) for line in range(4)]
        rounds.append((payload, reads))

        awid = rng.randrange(4)
        env.write(awid=awid, addr=buffer, length=8, data=payload)
        env.write(awid=awid, addr=flag, length=1, size=0, data=bytes([number + 1]))
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in consumers), 20000, "CPU reads")
    for number, (payload, reads) in enumerate(rounds):
        seen = b"".join(op.result[:64] for op in reads)
        if seen != payload:
            env.error(f"round {number}: CPU read a stale buffer after seeing the flag")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def cpus_contend_for_dma_lines(dut):
    env = X1Env(dut, seed=53, backpressure=0.3)
    await env.start()
    rng = random.Random(53)
    cpus = [env.add_cpu(agent) for agent in (4, 5)]
    shared = [0x30_0000 + 64 * line for line in range(8)]

    # CPUs write bytes 48..63 and DMA writes bytes 0..31 of the same lines
    for _ in range(40):
        cpu = rng.choice(cpus)
        cpu.write(rng.choice(shared) + 48, env.random_bytes(16))
        if rng.random() < 0.3:
            cpu.writeback(rng.choice(shared))
    for mode in (bm.DMODE_PER_ID, bm.DMODE_PER_PORT):
        await env.set_dmode(mode)
        for _ in range(48):
            line = rng.choice(shared)
            env.write(awid=rng.randrange(4), addr=line, length=1)
            if rng.random() < 0.2:
                await ClockCycles(dut.clk, rng.randrange(40))
        await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flow_limits_stop_aw_and_ar(dut):
    env = X1Env(dut, seed=54, backpressure=0, gaps=0)
    await env.start()

    # 64 lines waiting for W data stop AW: at most 32 bursts of two lines are taken
    env.w_source.pause = True
    for number in range(40):
        env.write(awid=number % 4, addr=0x10_0000 + 128 * number, length=4)
    await ClockCycles(dut.clk, 300)
    accepted = int(dut.aw_count.value)
    dut._log.info("%d two-line AW taken with W held back", accepted)
    if not 1 <= accepted <= 32:
        env.error(f"{accepted} AW taken with W held back, 1 to 32 expected")
    env.w_source.pause = False
    await env.wait_all()

    # 512 W beats owed stop AW: two 256-beat bursts are taken, the third waits
    base = int(dut.aw_count.value)
    env.w_source.pause = True
    for number in range(3):
        env.write(awid=5, addr=0x20_0000 + 0x1000 * number, length=256, size=0)
    await ClockCycles(dut.clk, 300)
    accepted = int(dut.aw_count.value) - base
    if accepted != 2:
        env.error(f"{accepted} long AW taken with W held back, 2 expected")
    env.w_source.pause = False
    await env.wait_all()

    # 512 R beats owed stop AR
    env.r_sink.pause = True
    for number in range(3):
        env.read(arid=6, addr=0x30_0000 + 0x1000 * number, length=256, size=0)
    await ClockCycles(dut.clk, 300)
    accepted = int(dut.ar_count.value)
    if accepted != 2:
        env.error(f"{accepted} long AR taken with R held back, 2 expected")
    env.r_sink.pause = False
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US * 3, timeout_unit="us")
async def random_soak(dut):
    env = X1Env(dut, seed=55, backpressure=0.4, gaps=0.3, home_options=dict(crd_stall=0.2))
    await env.start()
    rng = random.Random(55)
    cpus = [env.add_cpu(agent) for agent in (6, 7)]
    shared = [0x70_0000 + 64 * line for line in range(6)]
    env.shared_lines = set(shared)

    # Window 0 keeps the low 16 MiB, window 1 moves the next 16 MiB to 48 MiB
    await env.set_window(1, bm.Window(en=True, size_log2=24, base=0x1000, target=0x3000), apply=False)
    await env.set_window(0, bm.Window(en=True, size_log2=24, base=0, target=0))

    written = []
    for phase in range(4):
        await env.set_dmode(rng.choice((bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED)))
        for _ in range(40):
            cpu = rng.choice(cpus)
            if rng.random() < 0.5:
                cpu.write(rng.choice(shared) + 8 * rng.randrange(8), env.random_bytes(8))
            else:
                cpu.read(rng.choice(shared))
        for _ in range(70):
            draw = rng.random()
            awid = rng.randrange(16)
            base = rng.choice((0x20_0000, 0x120_0000)) + 0x4000 * phase + 0x400 * (awid % 8)
            if draw < 0.5:
                shape = random_burst(rng, base, 0x400)
                env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), **shape)
                written.append(shape)
            elif draw < 0.6:
                env.write(awid=awid, addr=rng.choice(shared), length=1)
            elif draw < 0.9:
                env.read(arid=rng.randrange(64), **random_burst(rng, 0x60_0000, 0x8000))
            else:
                env.read(arid=rng.randrange(64), **random_burst(rng, 0x400_0000, 0x1000))
        await env.wait_all()
        env.check_memory()

        # Everything written so far reads back, through its window
        for shape in rng.sample(written, 12):
            env.read(arid=rng.randrange(64), **shape)
        await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await env.finish()
