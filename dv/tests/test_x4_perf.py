import cocotb

from dv.env.env_x4 import DATA_BYTES, PORTS, X4Env, qos_value
from perf_budget import (
    CREDIT_LOOP,
    CREDIT_LOOP_SEEN,
    LEAST_CREDIT_FLOOR,
    ROUND_TRIP_SEEN,
    WINDOW_SKIP,
    check_pins,
    least_credits,
    rates,
    start_budget,
)

LINES_PER_PORT = 320
BRIDGE_BYTES = 32  # bytes per cycle of the one-port target
TARGET = 0.90
ROUND_TRIP_BOUND = 88  # the home's round trip at the pins that the write rate allows
PORT_CEILING = DATA_BYTES / BRIDGE_BYTES
SPREAD_LIMIT = 0.03  # of the run, between the first and the last port to finish


async def measure(dut, env, budget, ports, lines, floor=TARGET, round_trip=None):
    # One ID per port, per-ID mode, unshared full lines
    handles = {port: [] for port in ports}
    for port in ports:
        for number in range(lines):
            handles[port].append(env.write(awid=0, addr=0x100_0000 * (port + 1) + 64 * number,
                                           length=4, port=port))
    await env.wait_all(timeout_cycles=40000)

    first = min(env.ports[p].w_first_cycle for p in ports)
    last = max(env.ports[p].w_last_cycle for p in ports)
    cycles = last - first + 1
    whole = len(ports) * lines * 64 / cycles / BRIDGE_BYTES
    for port in ports:
        side = env.ports[port]
        own = lines * 64 / (side.w_last_cycle - side.w_first_cycle + 1) / BRIDGE_BYTES
        dut._log.info("port %d: %.3f of %d bytes per cycle (one port's ceiling %.2f), last W at "
                      "cycle %d", port, own, BRIDGE_BYTES, PORT_CEILING, side.w_last_cycle)
    ends = [handle.w_done_cycle for port in ports for handle in handles[port]]
    rate, window_lines, span = rates(ends)
    start = sorted(ends)[WINDOW_SKIP - 1]
    finish = [env.ports[p].w_last_cycle for p in ports]
    spread = (max(finish) - min(finish)) / cycles
    dut._log.info("W throughput over ports %s first to last %.3f of %d bytes per cycle (%d lines "
                  "in %d cycles)", list(ports), whole, BRIDGE_BYTES, len(ports) * lines, cycles)
    limit = f"target {TARGET:.2f}" if floor == TARGET else f"floor {floor:.2f}"
    dut._log.info("W throughput over ports %s sustained %.3f of %d bytes per cycle (%d lines in %d "
                  "cycles after the first %d), %s", list(ports), rate, BRIDGE_BYTES,
                  window_lines, span, WINDOW_SKIP, limit)
    dut._log.info("ports finish within %d cycles, %.1f%% of the run, limit %.0f%%",
                  max(finish) - min(finish), 100 * spread, 100 * SPREAD_LIMIT)
    budget.report(dut._log, start)
    if round_trip is not None:
        check_pins(env, budget, start, round_trip, CREDIT_LOOP)
    if rate < floor:
        env.error(f"sustained W throughput {rate:.3f} of {BRIDGE_BYTES} bytes per cycle over ports "
                  f"{list(ports)} is below {floor:.2f}")
    if spread > SPREAD_LIMIT:
        env.error(f"ports with equal weights and work finish {max(finish) - min(finish)} cycles "
                  f"apart, {100 * spread:.1f}% of the run")
    await env.finish()


@cocotb.test(timeout_time=500, timeout_unit="us")
async def full_line_write_throughput_four_ports(dut):
    env = X4Env(dut, seed=171, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, range(PORTS), LINES_PER_PORT)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def full_line_write_throughput_four_ports_at_round_trip_bound(dut):
    env = X4Env(dut, seed=174, round_trip=ROUND_TRIP_BOUND - ROUND_TRIP_SEEN,
                credit_loop=CREDIT_LOOP - CREDIT_LOOP_SEEN, backpressure=0, gaps=0)
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, range(PORTS), LINES_PER_PORT, TARGET, ROUND_TRIP_BOUND)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def full_line_write_throughput_four_ports_at_least_credits(dut):
    env = X4Env(dut, seed=175, round_trip=60, credit_loop=CREDIT_LOOP - CREDIT_LOOP_SEEN,
                backpressure=0, gaps=0, home_options=least_credits(CREDIT_LOOP))
    budget = start_budget(dut, env)
    await env.start()
    await measure(dut, env, budget, range(PORTS), LINES_PER_PORT, LEAST_CREDIT_FLOOR,
                  60 + ROUND_TRIP_SEEN)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def full_line_write_throughput_two_ports(dut):
    env = X4Env(dut, seed=172, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    budget = start_budget(dut, env)
    await env.start()

    # Two ports share the pools, so each gets half of every pool
    for port in range(PORTS):
        if port < 2:
            value = qos_value(weight=1, wr_trk=24, rd_trk=24, wr_slot=48, rd_slot=32)
        else:
            value = qos_value(weight=1, wr_trk=0, rd_trk=0, wr_slot=0, rd_slot=0)
        await env.set_qos(port, value, apply=False)
    await env.apply()
    await measure(dut, env, budget, range(2), 2 * LINES_PER_PORT)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def full_line_writes_follow_port_weights(dut):
    env = X4Env(dut, seed=173, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()

    # Port 0 at weight 2 and the others at 1, with trackers and burst slots for the shares that
    # the weights give. A slot is held until the B handshake, about 160 cycles per line here.
    weights = (2, 1, 1, 1)
    trackers = (18, 10, 10, 10)
    slots = (36, 20, 20, 20)
    for port in range(PORTS):
        value = qos_value(weight=weights[port], wr_trk=trackers[port], rd_trk=12,
                          wr_slot=slots[port], rd_slot=16)
        await env.set_qos(port, value, apply=False)
    await env.apply()

    handles = {port: [] for port in range(PORTS)}
    for port in range(PORTS):
        for number in range(LINES_PER_PORT):
            handles[port].append(env.write(awid=0, addr=0x100_0000 * (port + 1) + 64 * number,
                                           length=4, port=port))
    await env.wait_all(timeout_cycles=40000)

    # Lines each port completes while every port still has lines to send
    ends = sorted(handle.w_done_cycle for port in range(PORTS) for handle in handles[port])
    start = ends[WINDOW_SKIP - 1]
    stop = min(env.ports[p].w_last_cycle for p in range(PORTS))
    counts = [sum(1 for handle in handles[p] if start < handle.w_done_cycle <= stop)
              for p in range(PORTS)]
    share = [count / sum(counts) for count in counts]
    expect = [weight / sum(weights) for weight in weights]
    dut._log.info("lines per port from cycle %d to %d: %s, shares %s, weights give %s", start,
                  stop, counts, [f"{value:.3f}" for value in share],
                  [f"{value:.3f}" for value in expect])
    for port in range(PORTS):
        if abs(share[port] - expect[port]) > 0.1 * expect[port]:
            env.error(f"port {port} took {share[port]:.3f} of the lines, its weight gives "
                      f"{expect[port]:.3f}")
    await env.finish()
