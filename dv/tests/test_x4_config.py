import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env_x4 import PORTS, QOS_RESET, X4Env, qos_value, random_burst
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT
from window_common import WINDOW_CHANGE_LIMIT, WRITES_IN_FLIGHT, timed_apply, writes_in_flight

LIMIT_US = 600
GRANT_HOLD = 250  # a line of a 128-bit port takes four W beats, so the port fills more slowly
RUNNING_GAP = 128  # longest pause of W beats on a port that keeps running


def base_of(port):
    return 0x100_0000 * (port + 1)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def register_reset_values(dut):
    env = X4Env(dut, seed=131)
    await env.start()
    expected = {bm.REG_ID: (bm.ID_MAGIC << 16) | (PORTS << 8) | bm.ID_VERSION}
    for port in range(PORTS):
        for active in (False, True):
            expected[bm.port_reg(port, bm.REG_PORT_DMODE, active)] = bm.DMODE_PER_ID
            expected[bm.port_reg(port, bm.REG_PORT_QOS, active)] = qos_value(**QOS_RESET)
            expected[bm.window_reg(port, 0, bm.REG_PORT_WIN_CFG, active)] = 1 | (40 << 8)
            expected[bm.window_reg(port, 1, bm.REG_PORT_WIN_CFG, active)] = 0
    for addr, value in expected.items():
        seen = await env.reg_read(addr)
        if seen != value:
            env.error(f"register {addr:#05x} reads {seen:#010x} after reset, expected {value:#010x}")
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def domain_numbers_per_port(dut):
    env = X4Env(dut, seed=132, backpressure=0, gaps=0)
    await env.start()

    # A W parity error fails the burst's domain, which DOM_FAILED shows by number
    await env.set_dmode(bm.DMODE_PER_PORT, apply=False, port=3)
    await env.set_dmode(bm.DMODE_RELAXED, apply=False, port=1)
    await env.apply()
    env.write(awid=5, addr=base_of(2), length=8, w_par_beat=5, port=2)
    env.write(awid=9, addr=base_of(3), length=8, w_par_beat=2, port=3)
    env.write(awid=7, addr=base_of(0), length=4, w_par_beat=0, port=0)
    env.write(awid=7, addr=base_of(1), length=4, w_par_beat=1, port=1)
    await env.wait_all()
    must = {(2 << 4) | 5, 3 << 4, 7}
    if set(env.model.failed) != must:
        env.error(f"model failed domains {sorted(env.model.failed)}, expected {sorted(must)}")
    await env.check_failed_domains()

    # Writes of other IDs and ports are unaffected
    for port in range(PORTS):
        env.write(awid=6, addr=base_of(port) + 0x1000, length=4, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def window_change_on_one_port(dut):
    env = X4Env(dut, seed=133, backpressure=0.1, gaps=0.1, home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    rng = random.Random(133)
    changed = 0
    others = [port for port in range(PORTS) if port != changed]

    # Caps that let the changed port hold every write tracker, and its new window in the shadow
    caps = dict(QOS_RESET, wr_trk=WRITES_IN_FLIGHT, wr_slot=WRITES_IN_FLIGHT)
    await env.set_qos(changed, qos_value(**caps))
    await env.set_window(1, bm.Window(en=True, size_log2=16, base=0x800, target=0x900),
                         apply=False, port=changed)

    # 48 one-line writes on the changed port, grants held back long enough for all to go out
    lines = set()
    for number in range(WRITES_IN_FLIGHT):
        line = base_of(changed) + 64 * number
        lines.add(line)
        env.home.delay_next(OP_GRANT, line, GRANT_HOLD)
        env.write(awid=rng.randrange(16), addr=line, length=4, port=changed)
    side = env.ports[changed]

    def in_flight():
        return writes_in_flight(flits, lines, int(side.check["aw_count"].value), len(side.b_cycles))

    await env.fabric.wait_for(lambda: min(in_flight()) >= WRITES_IN_FLIGHT, 2000,
                              "48 writes in flight")

    # Steady traffic on the other ports from the apply on
    for _ in range(300):
        port = rng.choice(others)
        awid = rng.randrange(16)
        env.write(awid=awid, port=port,
                  **random_burst(rng, base_of(port) + 0x1000 * awid, 0x1000, max_length=8))
        if rng.random() < 0.3:
            env.read(arid=rng.randrange(16), port=port,
                     **random_burst(rng, base_of(port) + 0x10_0000, 0x4000, max_length=8))

    # Handshakes of the other ports while the transfer runs
    seen = {port: [] for port in others}
    accepted = {port: 0 for port in others}
    running = [True]

    async def watch():
        while running[0]:
            await RisingEdge(dut.clk)
            for port in others:
                if (int(getattr(dut, f"s{port}_axi_wvalid").value)
                        and int(getattr(dut, f"s{port}_axi_wready").value)):
                    seen[port].append(env.fabric.now())
                if (int(getattr(dut, f"s{port}_axi_awvalid").value)
                        and int(getattr(dut, f"s{port}_axi_awready").value)):
                    accepted[port] += 1

    watcher = cocotb.start_soon(watch())
    start = env.fabric.now()
    took, loaded = await timed_apply(env, in_flight)
    running[0] = False
    await watcher
    dut._log.info("window change on port %d with %d get-ownerships and %d AWs without B "
                  "outstanding at CMD.apply took %d cycles (limit %d)", changed, *loaded, took,
                  WINDOW_CHANGE_LIMIT)
    if took > WINDOW_CHANGE_LIMIT:
        env.error(f"window change took {took} cycles, the limit is {WINDOW_CHANGE_LIMIT}")
    for port in others:
        cycles = [start] + seen[port] + [start + took]
        gap = max(b - a for a, b in zip(cycles, cycles[1:]))
        dut._log.info("port %d: %d AW and %d W beats during the transfer, longest W gap %d "
                      "cycles", port, accepted[port], len(seen[port]), gap)
        if not accepted[port] or gap > RUNNING_GAP:
            env.error(f"port {port} stalled during the window change on port {changed}: "
                      f"{accepted[port]} AW, {len(seen[port])} W beats, longest W gap {gap} "
                      f"cycles of {took}")

    # The new window translates on the changed port only
    env.write(awid=1, addr=0x80_0040, length=4, port=changed)
    env.read(arid=1, addr=0x80_0040, length=4, port=changed)
    env.write(awid=1, addr=base_of(1) + 0x80_0040, length=4, port=1)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def weights_share_the_write_engine(dut):
    # A short round trip leaves the engine intake, one line every two cycles, as the only limit.
    env = X4Env(dut, seed=134, round_trip=20, credit_loop=20, backpressure=0, gaps=0)
    await env.start()
    weights = [4, 2, 1, 1]
    for port, weight in enumerate(weights):
        await env.set_qos(port, qos_value(weight, 12, 12, 24, 16), apply=False)
    await env.apply()
    lines = 240
    for port in range(PORTS):
        for number in range(lines):
            env.write(awid=0, addr=base_of(port) + 64 * number, length=4, port=port)

    # Lines per port over a window while every port is still backlogged
    counts = [0] * PORTS
    await ClockCycles(dut.clk, 300)
    window = 400
    for _ in range(window):
        await RisingEdge(dut.clk)
        for port in range(PORTS):
            if (int(getattr(dut, f"s{port}_axi_wvalid").value)
                    and int(getattr(dut, f"s{port}_axi_wready").value)):
                counts[port] += 1
    rates = [count / 4 / window for count in counts]
    expected = [0.5 * weight / sum(weights) for weight in weights]
    dut._log.info("lines per cycle by port %s, expected from the weights %s",
                  [round(rate, 3) for rate in rates], [round(rate, 3) for rate in expected])
    for port in range(PORTS):
        if abs(rates[port] - expected[port]) > 0.1 * expected[port] + 0.01:
            env.error(f"port {port} took {rates[port]:.3f} lines per cycle, weights give "
                      f"{expected[port]:.3f}")
    await env.wait_all()
    env.check_memory()
    await env.finish()
