import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import DATA_BYTES, PORTS, X4Env, random_burst, random_strobes
from dv.model import bridge as bm
from dv.model.flit import OP_WR_ACK

LIMIT_US = 800
FULL = (1 << DATA_BYTES) - 1
BEATS_PER_LINE = 4
FLUSH_LIMIT = 4000


def base_of(port):
    return 0x100_0000 * (port + 1)


def traffic(env, rng, count, offset, ports=range(PORTS)):
    for _ in range(count):
        port = rng.choice(list(ports))
        base = base_of(port) + offset
        awid = rng.randrange(16)
        if rng.random() < 0.6:
            shape = random_burst(rng, base + 0x1000 * (awid % 8), 0x1000, max_length=12)
            env.write(awid=awid, strobes=random_strobes(rng, shape["length"]), port=port,
                      **shape)
        else:
            env.read(arid=awid, port=port,
                     **random_burst(rng, base + 0x10_0000, 0x4000, max_length=12))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fatal_control_parity_on_one_port(dut):
    """A LEN parity error on port 1 while every port is busy: no answer for that burst, its W
    beats are taken, the whole bridge flushes, and every port refuses new work until resume."""
    env = X4Env(dut, seed=801)
    await env.start()
    rng = random.Random(801)
    traffic(env, rng, 60, 0)
    fatal = env.write(awid=4, addr=base_of(1) + 0x8000, length=2 * BEATS_PER_LINE,
                      aw_ctl_par=(bm.CTL_LEN,), port=1)
    assert not fatal.expect.answered
    env.relax_outstanding()
    await env.fabric.wait_for(lambda: fatal.w_done_cycle is not None, 3000,
                              "W beats of the burst with a fatal AW parity error")
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=FLUSH_LIMIT)
    await env.wait_all()
    if fatal.b_cycle is not None:
        env.error("the burst with a corrupted LEN was answered")

    # Every port refuses new work in the safe state
    for port in range(PORTS):
        refused = env.write(awid=5, addr=base_of(port) + 0x9000, length=BEATS_PER_LINE,
                            port=port)
        env.read(arid=5, addr=base_of(port) + 0x9000, length=BEATS_PER_LINE, port=port)
        assert refused.expect.resp == {bm.SLVERR}
    await env.wait_all()
    await env.check_failed_domains()
    await env.resume()
    traffic(env, rng, 40, 0x20_0000)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_writes_in_flight_and_snoops(dut):
    """A software flush with 48 writes on contended lines from every port ends within the limit,
    with no line left owned and no stale message at the home."""
    env = X4Env(dut, seed=802, backpressure=0, gaps=0, home_options=dict(jitter=30))
    await env.start()
    rng = random.Random(802)
    cpus = [env.add_cpu(agent) for agent in (13, 14, 15)]
    shared = [0x5D_0000 + 0x40 * line for line in range(12)]
    env.shared_lines = set(shared)
    handles = []
    for number in range(48):
        handle = env.write(awid=number % 8, addr=rng.choice(shared), length=2,
                           strobes=[FULL, FULL], port=number % PORTS)
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handles.append(handle)
        rng.choice(cpus).write(rng.choice(shared) + 32 + rng.randrange(4) * 8,
                               env.random_bytes(8))
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] > 30, 5000, "traffic on REQ")

    took = await env.flush()
    dut._log.info("flush with writes in flight and snoops took %d cycles (limit %d)", took,
                  FLUSH_LIMIT)
    if took > FLUSH_LIMIT:
        env.error(f"flush took {took} cycles, the limit is {FLUSH_LIMIT}")
    for handle in handles:
        await handle.wait()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 10000, "CPU programs")
    await env.fabric.wait_idle()
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the flush")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages at the home")
    state = await env.reg_read(bm.REG_STATE)
    if (state >> 3) & 1:
        env.error(f"STATE {state:#x} shows a forced end after a flush that reached no limit")

    await env.check_failed_domains()
    await env.resume()
    for port in range(PORTS):
        env.write(awid=2, addr=shared[port], length=2, strobes=[FULL, FULL], port=port)
    await env.wait_all()
    await env.finish()


@cocotb.parametrize(seed=[811, 812, 813])
@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def random_resets(dut, seed):
    """Resets of one to seven cycles at random points, CPUs on shared lines throughout, and
    sometimes an access on every port in the first cycle after reset."""
    rng = random.Random(seed)
    env = X4Env(dut, seed=seed, backpressure=rng.choice((0, 0.3)), gaps=rng.choice((0, 0.3)))
    await env.start()
    cpus = [env.add_cpu(agent) for agent in (5, 6)]
    shared = [0x50_0000 + 64 * line for line in range(4)]
    env.shared_lines = set(shared)

    for number in range(3):
        for _ in range(50):
            draw = rng.random()
            port = rng.randrange(PORTS)
            if draw < 0.15:
                env.write(awid=rng.randrange(8), addr=rng.choice(shared), length=2, port=port)
            elif draw < 0.25:
                rng.choice(cpus).write(rng.choice(shared) + 32, env.random_bytes(16))
            else:
                traffic(env, rng, 1, 0x10_0000 * number, ports=[port])
        await ClockCycles(dut.clk, rng.randrange(5, 400))
        await env.reset(cycles=rng.randrange(1, 8), link_up=False)
        if rng.random() < 0.5:
            handles = []
            for port in range(PORTS):
                handles.append(env.write(awid=1, addr=base_of(port) + 0x60_0000 + 0x1000 * number,
                                         length=BEATS_PER_LINE, port=port))
                handles.append(env.read(arid=1, addr=base_of(port) + 0x61_0000,
                                        length=BEATS_PER_LINE, port=port))
            for handle in handles:
                await handle.wait()
    traffic(env, rng, 40, 0x40_0000)
    await env.wait_all()
    env.check_memory()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 30000, "CPU programs")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_masters_stalled(dut):
    """The flush ends on the fabric side while port 2 holds its W data, port 3 holds BREADY and
    port 1 holds RREADY. The AXI side then finishes at the masters' pace, and the writes whose
    data came only after the flush are answered SLVERR."""
    env = X4Env(dut, seed=803, backpressure=0, gaps=0)
    await env.start()
    rng = random.Random(803)
    env.ports[2].w_source.pause = True
    starved = [env.write(awid=number, addr=base_of(2) + 0x1000 * number,
                         length=2 * BEATS_PER_LINE, port=2) for number in range(3)]
    env.hold_ready(3, b=True)
    env.hold_ready(1, r=True)
    for number in range(6):
        env.write(awid=number, addr=base_of(3) + 0x100 * number, length=BEATS_PER_LINE, port=3)
    for number in range(4):
        env.read(arid=number, addr=base_of(1) + 0x100 * number, length=2 * BEATS_PER_LINE, port=1)
    traffic(env, rng, 20, 0, ports=[0])
    await env.fabric.wait_for(lambda: int(dut.s2_aw_count.value) == 3, 500, "port 2's AW")
    await ClockCycles(dut.clk, 300)

    took = await env.flush()
    dut._log.info("flush with three masters stalled took %d cycles (limit %d)", took, FLUSH_LIMIT)
    if took > FLUSH_LIMIT:
        env.error(f"flush took {took} cycles, the limit is {FLUSH_LIMIT}")
    env.ports[2].w_source.pause = False
    env.hold_ready(3, b=False)
    env.hold_ready(1, r=False)
    await env.wait_all()
    for handle in starved:
        if handle.bresp != bm.SLVERR:
            env.error(f"write whose W data came after the flush answered "
                      f"{bm.RESP_NAMES[handle.bresp]}, SLVERR expected")
    await env.check_failed_domains()
    await env.resume()
    traffic(env, rng, 40, 0x20_0000)
    await env.wait_all()
    env.check_memory()
    await env.finish()


# REFUSAL OF AN ORDERED DOMAIN AT THE HOME (H11)
def write_lines(env, port, awid, offset, count):
    addr = base_of(port) + 0x60_0000 + offset
    handle = env.write(awid=awid, addr=addr, length=BEATS_PER_LINE * count, port=port)
    if bm.FC_WACK_ERR in handle.expect.faults:
        env.expect_fault(bm.FC_WACK_ERR)
    handle.addresses = [addr + bm.LINE_BYTES * number for number in range(count)]
    return handle


def fail_line(env, handle, index):
    """The home answers written line index of handle with error status."""
    env.home.fail_next(OP_WR_ACK, handle.expect.lines[index].line)
    env.model.write_ack_error(handle.expect, index)
    handle.model_resp = set(handle.expect.resp)
    env.expect_fault(bm.FC_WACK_ERR)


def handled(env, handle):
    return [record.status for record in env.home.log if record.line in handle.addresses]


def check_outcome(env, handles, what):
    """Bursts the model answers SLVERR must have every line refused, the others every line
    applied with their bytes."""
    for handle in handles:
        status = "refused" if handle.expect.resp == {bm.SLVERR} else "applied"
        seen = handled(env, handle)
        if seen != [status] * len(handle.addresses):
            env.error(f"{what}: port {handle.port} {handle.expect.describe()} handled as {seen} "
                      f"at the home, {status} expected")


def check_refusing(env, domains, what):
    if env.home.refused_domains() != domains:
        env.error(f"{what}: the home refuses domains {[hex(d) for d in env.home.refused_domains()]},"
                  f" {[hex(d) for d in domains]} expected")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_ack_error_refuses_one_domain(dut):
    """A write-ack with error status on ports in per-ID, per-port strict and relaxed mode. The
    home refuses the per-ID domain {port, ID} and the per-port domain {port, 0}, and nothing for
    the relaxed port. Every other domain, relaxed line and read goes on, no domain is marked
    failed, the refusal follows the domain number across a mode change and outlives a flush and
    resume, and a reset ends it."""
    env = X4Env(dut, seed=1901, backpressure=0, gaps=0)
    await env.start()
    modes = [bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED, bm.DMODE_PER_PORT]
    for port, mode in enumerate(modes):
        await env.set_dmode(mode, apply=False, port=port)
    await env.apply()

    failing = []
    for port, awid, index in ((0, 5, 2), (1, 2, 1), (2, 5, 2)):
        handle = write_lines(env, port, awid, 0, 4)
        fail_line(env, handle, index)
        failing.append(handle)
    later = [write_lines(env, port, awid, 0x1000 * (number + 1), 2)
             for number, (port, awid) in enumerate(((0, 5), (0, 6), (0, 0), (1, 2), (1, 0),
                                                    (1, 9), (2, 5), (3, 2), (3, 0)))]
    reads = [env.read(arid=2, addr=base_of(port) + 0x70_0000, length=2 * BEATS_PER_LINE,
                      port=port) for port in range(PORTS)]
    await env.wait_all()
    expected = {0: ["applied", "applied", "failed", "refused"],
                1: ["applied", "failed", "refused", "refused"]}
    for port, handle in zip((0, 1), failing):
        if handled(env, handle) != expected[port]:
            env.error(f"the failing burst of port {port} was handled as {handled(env, handle)}")
    if sorted(handled(env, failing[2])) != ["applied", "applied", "applied", "failed"]:
        env.error(f"the failing relaxed burst was handled as {handled(env, failing[2])}")
    check_outcome(env, later, "first round")
    if sorted(h.expect.resp == {bm.SLVERR} for h in later).count(True) != 4:
        env.error("the model refused other than four bursts of the first round")
    if any(set(read.rresp) != {bm.OKAY} for read in reads):
        env.error("a read of a refused port was not OKAY")
    check_refusing(env, [0x05, 0x10], "first round")

    # The domain number decides: port 1 per-ID puts ID 0 into 0x10, port 0 per-port uses 0x00
    await env.set_dmode(bm.DMODE_PER_ID, apply=False, port=1)
    await env.set_dmode(bm.DMODE_PER_PORT, apply=False, port=0)
    await env.apply()
    changed = [write_lines(env, port, awid, 0x1_0000 + 0x1000 * number, 2)
               for number, (port, awid) in enumerate(((1, 0), (1, 1), (0, 5), (0, 9)))]
    await env.wait_all()
    check_outcome(env, changed, "after the mode change")
    if [h.expect.resp == {bm.SLVERR} for h in changed] != [True, False, False, False]:
        env.error("the model does not carry the refusal of domain 0x10 to port 1 ID 0")

    # A flush and resume keep the link up
    await env.flush()
    await env.wait_all()
    await env.resume()
    again = [write_lines(env, 1, 0, 0x2_0000, 1), write_lines(env, 0, 5, 0x2_1000, 1)]
    await env.wait_all()
    check_outcome(env, again, "after a flush and resume")
    await env.check_failed_domains()

    # The reset drops the link, so the refusal ends
    await env.reset()
    env.status_base = len(env.expected_faults)
    check_refusing(env, [], "after the reset")
    after = [write_lines(env, port, awid, 0x3_0000 + 0x1000 * number, 2)
             for number, (port, awid) in enumerate(((0, 5), (1, 2), (1, 0)))]
    await env.wait_all()
    check_outcome(env, after, "after the reset")
    env.check_memory()
    await env.finish()
