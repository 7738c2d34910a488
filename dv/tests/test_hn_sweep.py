import cocotb

from dv.env.hn_ext import HFC, HINJ
from dv.env.hn_scenarios import quiet_cpus
from dv.env.hn_sweep import (
    DAT_DATA_BITS,
    DAT_HEADER_BITS,
    FLIT_PIN_BITS,
    Sweep,
    SweepEnv,
    check_sweep,
    interleave,
    pin_job,
    point_job,
    rotating,
    spread_over,
    until,
)

LIMIT_US = 4000
AGENTS = (0, 1, 2, 3)
EVERY_BIT = {"req": 0, "srsp": 1, "dati": 2}  # the other agents take one bit of each byte, rotating
SNP_POINT_AGENTS = (2, 3)  # point 3, each bit on one of them, where the pin flips leave room
MEM_R_CONTROL_BITS = range(0, 11)
MEM_R_DATA_BITS = range(11, 299)
MEM_B_BITS = range(0, 10)


def channel_bits(channel, agent):
    bits = range(FLIT_PIN_BITS)
    return list(bits) if agent == EVERY_BIT[channel] else rotating(bits, agent)


def agent_jobs():
    """Per agent: its pin flips, and its share of point 3 (SNP) on agents 2 and 3."""
    jobs = {}
    snoops = spread_over(list(range(FLIT_PIN_BITS)), list(SNP_POINT_AGENTS))
    for agent in AGENTS:
        link = [[pin_job("req", bit, HFC["REQ_HDR_PAR"], True, "REQ pins") for bit in channel_bits("req", agent)],
                [pin_job("srsp", bit, HFC["SRSP_HDR_PAR"], True, "SRSP pins") for bit in channel_bits("srsp", agent)],
                [pin_job("dati", bit, HFC["DATI_HDR_PAR"], True, "DAT in header pins") for bit in DAT_HEADER_BITS],
                [point_job(HINJ["SNP"], "snp", bit, HFC["EGR_PAR"], True, "SNP point")
                 for bit in snoops.get(agent, [])]]
        data = [pin_job("dati", bit, HFC["DATI_DATA_PAR"], False, "DAT in data pins")
                for bit in (DAT_DATA_BITS if agent == EVERY_BIT["dati"] else rotating(DAT_DATA_BITS, agent))]
        jobs[agent] = interleave(interleave(*link), data)
    return jobs


# EVERY BIT AT THE AGENT PINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def agent_pins_every_bit(dut):
    """Every bit of REQ, SRSP and DAT in at the pins, and of point 3, each link coming back on its own."""
    # Flipped SNP flits are dropped by their agent, which the reference model cannot follow.
    env = SweepEnv(dut, seed=121, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x100_0000)
    jobs = agent_jobs()
    workers = [cocotb.start_soon(sweep.worker(agent, jobs[agent])) for agent in AGENTS]
    for worker in workers:
        await worker
    check_sweep(dut, env, sweep)
    await env.finish()


# EVERY BIT AT THE MEMORY PINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_pins_every_bit(dut):
    """Every bit of the R and B beats at the pins: R data is logged, R and B control are fatal."""
    # The reference model has no memory write errors, so it stays out of this sweep.
    env = SweepEnv(dut, seed=122, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x140_0000)
    port = env.ports[1]

    def arid_of(cycle, flipped=0):
        return next(arid for at, arid in env.core.r_beats if at == cycle) ^ flipped

    def other_beat(cycle):
        arid = arid_of(cycle)
        return next((at for at, seen in env.core.r_beats if at > cycle and seen == arid), None)

    async def read():
        sweep.read(1)

    for bit in MEM_R_DATA_BITS:
        await sweep.ready(1)
        if port.bad_dpar_allowed:
            sweep.fail(f"R pins bit {bit - 1}: the flipped beat did not reach DAT out with bad parity")
            port.bad_dpar_allowed = 0
        port.bad_dpar_allowed += 1
        await sweep.flip("R data pins", None, bit, HFC["MEM_RDATA_PAR"], arid_of, sweep.pin_memory("mem_r", bit),
                         read, fatal=False)
    await sweep.ready(1)
    if port.bad_dpar_allowed:
        sweep.fail("R pins: the last flipped beat did not reach DAT out with bad parity")
    for bit in MEM_R_CONTROL_BITS:
        flipped = 1 << bit if bit < 6 else 0
        await sweep.ready(1)
        await sweep.flip("R control pins", None, bit, HFC["MEM_RCTL_PAR"], lambda cycle: arid_of(cycle, flipped),
                         sweep.pin_memory("mem_r", bit), read, fatal=True, follower=other_beat)
        await env.reset_home()
        env.core.flips.clear()
        await env.wait_links()

    cpu = env.cpu(3)
    for bit in MEM_B_BITS:
        await sweep.ready(3)
        line = await sweep.owned_copy(3)

        async def write_back():
            cpu.write_back(line)

        async def stopped(cycle):
            if not await until(env, lambda: not any(port.ack_seen for port in env.ports), 200):
                sweep.fail(f"B pins bit {bit}: a link stayed up after the memory stop")
            status = await env.reg("STATUS")
            if status & 2 != 2:
                sweep.fail(f"B pins bit {bit}: STATUS {status:#x} after the memory stop")

        await sweep.flip("B pins", None, bit, HFC["MEM_BCTL_PAR"], None, sweep.pin_memory("mem_b", bit), write_back,
                         fatal=True, after=stopped)
        await env.reset_home()
        env.core.flips.clear()
        await env.wait_links()
    check_sweep(dut, env, sweep, links=False)
    await env.finish()


# EVERY BIT OF THE MEMORY INJECTION POINTS
MEM_W_BITS = range(0, 326)  # data, strobes, last, data parity, strobe parity, last parity
MEM_AX_BITS = range(0, 90)  # address, five control bytes, address parity, control parity


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_points_every_bit(dut):
    """Every bit of INJ_CTRL points 6 to 9: R and B are checked by the home, W and AW by the memory."""
    env = SweepEnv(dut, seed=123, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x160_0000)
    core = env.core
    port = env.ports[1]
    cpu = env.cpu(1)
    held = {}

    def arid_of(cycle, flipped=0):
        return next(arid for at, arid in core.r_beats if at == cycle) ^ flipped

    def other_beat(cycle):
        arid = arid_of(cycle)
        return next((at for at, seen in core.r_beats if at > cycle and seen == arid), None)

    async def read():
        sweep.read(1)

    async def write_back():
        cpu.write_back(held["line"])

    for bit in MEM_R_DATA_BITS:
        await sweep.ready(1)
        if port.bad_dpar_allowed:
            sweep.fail(f"MEM_R point bit {bit - 1}: the flipped beat did not reach DAT out with bad parity")
            port.bad_dpar_allowed = 0
        port.bad_dpar_allowed += 1
        await sweep.flip("MEM_R data point", None, bit, HFC["MEM_RDATA_PAR"], arid_of,
                         sweep.inject(HINJ["MEM_R"], bit, 0, "r"), read, fatal=False)
    await sweep.ready(1)
    if port.bad_dpar_allowed:
        sweep.fail("MEM_R point: the last flipped beat did not reach DAT out with bad parity")
    for bit in MEM_R_CONTROL_BITS:
        flipped = 1 << bit if bit < 6 else 0
        await sweep.ready(1)
        await sweep.flip("MEM_R control point", None, bit, HFC["MEM_RCTL_PAR"],
                         lambda cycle: arid_of(cycle, flipped), sweep.inject(HINJ["MEM_R"], bit, 0, "r"), read,
                         fatal=True, follower=other_beat)
        await env.reset_home()
        await env.wait_links()
    for bit in MEM_B_BITS:
        await sweep.ready(1)
        held["line"] = await sweep.owned_copy(1)

        async def stopped(cycle):
            if not await until(env, lambda: not any(port.ack_seen for port in env.ports), 200):
                sweep.fail(f"MEM_B point bit {bit}: a link stayed up after the memory stop")
            status = await env.reg("STATUS")
            if status & 2 != 2:
                sweep.fail(f"MEM_B point bit {bit}: STATUS {status:#x} after the memory stop")

        await sweep.flip("MEM_B point", None, bit, HFC["MEM_BCTL_PAR"], None, sweep.inject(HINJ["MEM_B"], bit, 0, "b"),
                         write_back, fatal=True, after=stopped)
        await env.reset_home()
        await env.wait_links()

    # W and AW leave with the flip, and only the memory can see it.
    unseen = {"MEM_W": [], "MEM_AX": []}
    for point, bits, text in (("MEM_W", MEM_W_BITS, "memory write"), ("MEM_AX", MEM_AX_BITS, "AW ")):
        for bit in bits:
            await sweep.ready(1)
            held["line"] = await sweep.owned_copy(1)
            entry = core.allow("memory", text, 4)
            await sweep.flip(f"{point} point", None, bit, None, None,
                             sweep.inject(HINJ[point], bit, 1, "dati"), write_back)
            await sweep.ready(1)
            if not await until(env, lambda: core.memory.idle(), 2000):
                sweep.fail(f"{point} point bit {bit}: the memory write did not end")
            if entry[2] == 4:
                unseen[point].append(bit)
            entry[2] = 0
            core.allowed_seen.clear()
    dut._log.info("W and AW bits whose flip the memory did not see: %s", unseen)
    check_sweep(dut, env, sweep, links=False)
    await env.finish()
