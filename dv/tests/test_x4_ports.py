import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env_x4 import PORTS, X4Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT

LIMIT_US = 600
BEATS_PER_LINE = 4


def base_of(port):
    return 0x100_0000 * (port + 1)


def apply_status(state):
    return (state >> 4) & 7


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def apply_adds_ports_to_a_running_transfer(dut):
    """A second apply adds port 2 to the transfer that waits for port 1. Port 2 closes at once,
    both ports are copied in one cycle, and ports 0 and 3 keep running meanwhile."""
    env = X4Env(dut, seed=701, backpressure=0, gaps=0)
    await env.start()

    # An apply with no written port is done at once
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    status = apply_status(await env.reg_read(bm.REG_STATE))
    if status != bm.APPLY_DONE:
        env.error(f"apply with no written port shows apply status {status}, DONE expected")

    # A held grant keeps port 1 busy
    held_line = base_of(1) + 0x2000
    env.home.delay_next(OP_GRANT, held_line, 600)
    held = env.write(awid=1, addr=held_line, length=BEATS_PER_LINE, port=1)
    await env.fabric.wait_for(lambda: held.aw_cycle is not None, 500, "the held write's AW")

    await env.reg_write(bm.port_reg(1, bm.REG_PORT_DMODE), bm.DMODE_RELAXED)
    env.model.set_dmode(1, bm.DMODE_RELAXED)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    await env.reg_write(bm.port_reg(2, bm.REG_PORT_DMODE), bm.DMODE_PER_PORT)
    env.model.set_dmode(2, bm.DMODE_PER_PORT)
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    start = env.fabric.now()
    status = apply_status(await env.reg_read(bm.REG_STATE))
    if status != bm.APPLY_BUSY:
        env.error(f"apply status {status} while port 1 is busy, BUSY expected")

    # Reads on the added port wait for the copy; writes on the other ports go on
    closed = [env.read(arid=3, addr=base_of(2) + 0x4000 + 64 * number, length=BEATS_PER_LINE,
                       port=2) for number in range(4)]
    running = []
    for port in (0, 3):
        for number in range(6):
            running.append(env.write(awid=number, addr=base_of(port) + 0x4000 + 64 * number,
                                     length=BEATS_PER_LINE, port=port))

    # Poll both active copies; they must change together
    last_old = start
    copied = None
    while copied is None and env.fabric.now() - start < 2000:
        cycle = env.fabric.now()
        mode_1 = await env.reg_read(bm.port_reg(1, bm.REG_PORT_DMODE, active=True))
        mode_2 = await env.reg_read(bm.port_reg(2, bm.REG_PORT_DMODE, active=True))
        new = (mode_1 == bm.DMODE_RELAXED, mode_2 == bm.DMODE_PER_PORT)
        if new == (True, True):
            copied = env.fabric.now()
        elif new == (False, False):
            last_old = cycle
        else:
            # Port 1 is read first, so a copy between the two reads shows port 2 new alone.
            # Port 1 new with port 2 still old means two copies.
            if new == (True, False):
                env.error(f"port 1 copied before port 2 at cycle {cycle}")
            copied = env.fabric.now()
    if copied is None:
        env.error("the transfer of ports 1 and 2 did not complete within 2,000 cycles")
        copied = env.fabric.now()
    dut._log.info("transfer of ports 1 and 2 copied %d cycles after the second apply",
                  copied - start)
    env.model.apply()
    status = apply_status(await env.reg_read(bm.REG_STATE))
    if status != bm.APPLY_DONE:
        env.error(f"apply status {status} after the copy, DONE expected")

    await env.wait_all()
    for read in closed:
        if read.ar_cycle <= last_old:
            env.error(f"AR on port 2 taken at cycle {read.ar_cycle}, while its transfer still "
                      f"waited (old configuration read at cycle {last_old})")
    early = [write for write in running if write.b_cycle is not None and write.b_cycle < last_old]
    if not early:
        env.error("no write of ports 0 and 3 completed while the transfer waited for port 1")

    # The new modes hold after the transfer
    for port in range(PORTS):
        for number in range(3):
            env.write(awid=number, addr=base_of(port) + 0x6000 + 64 * number,
                      length=BEATS_PER_LINE, port=port)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_miss_on_one_port(dut):
    """Port 2 maps a window that its traffic misses: DECERR with zero read data, a logged fault
    that names port 2, and no effect on the other ports."""
    env = X4Env(dut, seed=702)
    await env.start()
    await env.set_window(0, bm.Window(en=True, size_log2=24, base=0, target=0), port=2)
    misses = []
    for number in range(3):
        addr = base_of(2) + 0x1000 * number
        misses.append(env.write(awid=number, addr=addr, length=2 * BEATS_PER_LINE, port=2))
        misses.append(env.read(arid=number, addr=addr, length=2 * BEATS_PER_LINE, port=2))
        for port in (0, 1, 3):
            env.write(awid=number, addr=base_of(port) + 0x1000 * number,
                      length=2 * BEATS_PER_LINE, port=port)
            env.read(arid=number, addr=base_of(port) + 0x1000 * number,
                     length=2 * BEATS_PER_LINE, port=port)
    for handle in misses:
        assert handle.expect.resp == {bm.DECERR}
    await env.wait_all()
    first = await env.reg_read(bm.REG_FAULT_FIRST)
    if first != (1 << 31) | (2 << 8) | bm.FC_WIN_MISS:
        env.error(f"FAULT_FIRST {first:#010x}, expected the window miss of port 2")
    await env.clear_fault_status()
    await env.check_failed_domains()

    # Inside the window port 2 writes and reads normally
    env.write(awid=5, addr=0x10_0000, length=BEATS_PER_LINE, port=2)
    env.read(arid=5, addr=0x10_0000, length=BEATS_PER_LINE, port=2)
    await env.wait_all()
    env.check_memory()
    await ClockCycles(dut.clk, 10)
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def translation_on_every_port(dut):
    """Each port translates through its own windows, from 4 KiB to 16 MiB, up to the top of the
    address space and with two windows that overlap. The fabric agent checks the adjusted address
    parity of every request."""
    env = X4Env(dut, seed=703)
    await env.start()
    windows = {
        0: [(0, bm.Window(en=True, size_log2=16, base=0x800, target=0x12345))],
        1: [(0, bm.Window(en=True, size_log2=12, base=0x100, target=0xFFF_FFFF))],
        2: [(0, bm.Window()), (2, bm.Window(en=True, size_log2=20, base=0x300, target=0xA5A5A))],
        # Window 0 off; windows 1 and 2 overlap and the lower number wins
        3: [(0, bm.Window()), (1, bm.Window(en=True, size_log2=16, base=0x400, target=0x777)),
            (2, bm.Window(en=True, size_log2=24, base=0, target=0x3C00))],
    }
    for port, settings in windows.items():
        for index, window in settings:
            await env.set_window(index, window, apply=False, port=port)
    await env.apply()
    starts = {0: 0x80_0000, 1: 0x10_0000, 2: 0x30_0000, 3: 0x40_0000}
    for port, start in starts.items():
        for number in range(4):
            addr = start + 0x400 * number + 8 * number
            env.write(awid=number, addr=addr, length=5, port=port)
            env.read(arid=number, addr=addr, length=5, port=port)
    # Port 3 outside window 1, inside window 2
    env.write(awid=7, addr=0x41_0000, length=BEATS_PER_LINE, port=3)
    env.read(arid=7, addr=0x41_0000, length=BEATS_PER_LINE, port=3)
    await env.wait_all()
    for port, start in starts.items():
        target = env.model.translate(port, start)
        if target == start:
            env.error(f"port {port}: the test's window leaves {start:#x} untranslated")
        lines = [record.line for record in env.home.log if record.line >> 12 == target >> 12]
        if not lines:
            env.error(f"port {port}: no write-line reached the translated page {target:#x}")
    assert env.check_memory() > 0
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flow_limits_per_port(dut):
    """One port's held W or R data stops only that port's AW or AR, at the specification's limits,
    while the other ports keep working."""
    env = X4Env(dut, seed=704, backpressure=0, gaps=0)
    await env.start()
    held = 1
    others = [port for port in range(PORTS) if port != held]
    side = env.ports[held]
    aw_count = getattr(dut, f"s{held}_aw_count")
    ar_count = getattr(dut, f"s{held}_ar_count")

    async def others_finish(offset):
        for port in others:
            for number in range(6):
                env.write(awid=number, addr=base_of(port) + offset + 64 * number,
                          length=BEATS_PER_LINE, port=port)
                env.read(arid=number, addr=base_of(port) + offset + 64 * number,
                         length=BEATS_PER_LINE, port=port)
        await env.wait_all(timeout_cycles=3000, ports=others)

    # Lines waiting for W data: at least 4 and at most 32 two-line bursts are taken
    side.w_source.pause = True
    for number in range(40):
        env.write(awid=number % 4, addr=base_of(held) + 128 * number, length=2 * BEATS_PER_LINE,
                  port=held)
    await ClockCycles(dut.clk, 300)
    accepted = int(aw_count.value)
    dut._log.info("%d two-line AW taken on port %d with its W held back", accepted, held)
    if not 4 <= accepted <= 32:
        env.error(f"{accepted} two-line AW taken with W held back, 4 to 32 expected")
    await others_finish(0x1_0000)
    side.w_source.pause = False
    await env.wait_all()

    # W beats owed: two 256-beat bursts are taken, the third waits
    base = int(aw_count.value)
    side.w_source.pause = True
    for number in range(3):
        env.write(awid=5, addr=base_of(held) + 0x2_0000 + 0x1000 * number, length=256, size=0,
                  port=held)
    await ClockCycles(dut.clk, 300)
    accepted = int(aw_count.value) - base
    if accepted != 2:
        env.error(f"{accepted} long AW taken with W held back, 2 expected")
    await others_finish(0x3_0000)
    side.w_source.pause = False
    await env.wait_all()

    # R beats owed: two 256-beat bursts are taken, the third waits
    env.hold_ready(held, r=True)
    for number in range(3):
        env.read(arid=6, addr=base_of(held) + 0x4_0000 + 0x1000 * number, length=256, size=0,
                 port=held)
    await ClockCycles(dut.clk, 300)
    accepted = int(ar_count.value)
    if accepted != 2:
        env.error(f"{accepted} long AR taken with R held back, 2 expected")
    await others_finish(0x5_0000)
    env.hold_ready(held, r=False)
    await env.wait_all()
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def unsupported_shapes_on_every_port(dut):
    """A SIZE wider than the 128-bit bus, the reserved BURST code, a WRAP of three beats and an
    unaligned WRAP are answered SLVERR without fabric traffic and without a fault. Each is a
    dropped entry, so its per-ID domain is failed."""
    env = X4Env(dut, seed=705)
    await env.start()
    flits = FlitLog(env.fabric)
    shapes = (
        ("SIZE wider than the bus", dict(length=2, size=5)),
        ("reserved BURST", dict(length=2, size=4, burst=3)),
        ("WRAP of three beats", dict(length=3, size=4, burst=bm.WRAP)),
        ("unaligned WRAP", dict(length=4, size=4, burst=bm.WRAP, offset=8)),
    )
    refused = []
    for port in range(PORTS):
        for number, (name, shape) in enumerate(shapes):
            shape = dict(shape)
            addr = base_of(port) + 0x7_0000 + 0x1000 * number + shape.pop("offset", 0)
            for handle in (env.write(awid=8 + number, addr=addr, port=port, **shape),
                           env.read(arid=8 + number, addr=addr, port=port, **shape)):
                if handle.expect.resp != {bm.SLVERR} or handle.expect.performed:
                    env.error(f"the model performs {name}: {handle.expect.describe()}")
                refused.append((name, addr, handle))
            # A good burst behind it on another ID
            env.write(awid=number, addr=addr + 0x800, length=BEATS_PER_LINE, port=port)
            env.read(arid=number, addr=addr + 0x800, length=BEATS_PER_LINE, port=port)
    await env.wait_all()
    for name, addr, handle in refused:
        requests = [msg for _, msg in flits.messages("req") if msg.line == addr - addr % 64]
        if requests:
            env.error(f"{name} at {addr:#x} sent {len(requests)} requests to the home")

    # In a failed domain a burst with bytes is SLVERR, one without a strobe OKAY
    for port in range(PORTS):
        addr = base_of(port) + 0x7_8000
        env.write(awid=8, addr=addr, length=BEATS_PER_LINE, port=port)
        empty = env.write(awid=8, addr=addr + 0x100, length=BEATS_PER_LINE,
                          strobes=[0] * BEATS_PER_LINE, port=port)
        if empty.expect.resp != {bm.OKAY}:
            env.error(f"the model answers {empty.expect.describe()}")
    await env.wait_all()
    env.check_memory()
    await env.check_failed_domains()
    await env.finish()
