import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import DATA_BYTES, PORTS, X4Env, qos_value
from dv.env.fabric import FlitLog

LINE = 64
BEATS_PER_LINE = LINE // DATA_BYTES
FABRIC_BYTES = 32  # bytes per cycle of DAT in and of one reorder-buffer read
BURST_LINES = 16
BURSTS_PER_PORT = 12
SKIP_BEATS = 64  # beats of each port left out at the start of the window
TRACKERS = 48
BUFFER_SKIP = 16  # cycles after RREADY opens in which the output stages empty
BUFFER_WINDOW = 48  # cycles after those, while buffered lines remain on every port


# HELPERS
async def share_pools(env, ports):
    """Give the reading ports equal shares of the read trackers and burst slots."""
    trackers = 48 // len(ports)
    slots = 64 // len(ports)
    for port in range(PORTS):
        if port in ports:
            value = qos_value(weight=1, wr_trk=12, rd_trk=trackers, wr_slot=24, rd_slot=slots)
        else:
            value = qos_value(weight=1, wr_trk=12, rd_trk=0, wr_slot=24, rd_slot=0)
        await env.set_qos(port, value, apply=False)
    await env.apply()


def queue_reads(env, ports, base):
    for port in ports:
        for number in range(BURSTS_PER_PORT):
            env.read(arid=number % 4, port=port, length=BURST_LINES * BEATS_PER_LINE,
                     addr=base + 0x100_0000 * (port + 1) + 0x1000 * number)


def window_rates(env, ports):
    """Beats per cycle of each port while every port still had beats to return."""
    start = max(env.ports[p].r_beat_cycles[SKIP_BEATS] for p in ports)
    stop = min(env.ports[p].r_beat_cycles[-1] for p in ports)
    counts = [sum(1 for cycle in env.ports[p].r_beat_cycles if start < cycle <= stop)
              for p in ports]
    return [count / (stop - start) for count in counts], stop - start


def report(env, what, ports, rates, cycles):
    total = sum(rates) * DATA_BYTES
    env.log.info("%s, %d ports: %s beats per cycle per port over %d cycles, %.1f of %d bytes per "
                 "cycle in all", what, len(ports), ", ".join(f"{rate:.3f}" for rate in rates),
                 cycles, total, FABRIC_BYTES)


# DATA STREAMED FROM THE HOME
@cocotb.parametrize(ports=[(0, 1, 2), (0, 1, 2, 3)])
@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_reads_streamed(dut, ports):
    """Ports read 16-line bursts with RREADY high, so R follows the data from the home."""
    env = X4Env(dut, seed=181, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()
    await share_pools(env, ports)
    queue_reads(env, ports, 0x10_0000)
    await env.wait_all(timeout_cycles=40000)
    rates, cycles = window_rates(env, ports)
    report(env, "streamed from the home", ports, rates, cycles)
    await env.finish()


# DATA ALREADY IN THE REORDER BUFFER
@cocotb.parametrize(ports=[(0, 1, 2), (0, 1, 2, 3)])
@cocotb.test(timeout_time=400, timeout_unit="us")
async def full_line_reads_from_a_full_buffer(dut, ports):
    """RREADY is held low until every read tracker holds its line, then opened on every port,
    so the first beats are limited by the single reorder-buffer read per cycle alone."""
    env = X4Env(dut, seed=182, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()
    await share_pools(env, ports)
    for port in ports:
        env.hold_ready(port, r=True)
    flits = FlitLog(env.fabric)
    queue_reads(env, ports, 0x20_0000)
    await env.fabric.wait_for(
        lambda: sum(1 for _, channel, _ in flits.flits if channel == "dati") >= 2 * TRACKERS,
        3000, "the data of every read tracker returned")
    await ClockCycles(dut.clk, 100)
    opened = env.fabric.now()
    for port in ports:
        env.hold_ready(port, r=False)
    await env.wait_all(timeout_cycles=40000)
    start = opened + BUFFER_SKIP
    counts = [sum(1 for cycle in env.ports[p].r_beat_cycles
                  if start < cycle <= start + BUFFER_WINDOW) for p in ports]
    rates = [count / BUFFER_WINDOW for count in counts]
    cycles = BUFFER_WINDOW
    report(env, "from a full buffer", ports, rates, cycles)
    await env.finish()
