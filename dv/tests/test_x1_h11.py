import cocotb

from dv.env.env import X1Env
from dv.model import bridge as bm
from dv.model.flit import OP_WR_ACK

LIMIT_US = 600
LINE_BEATS = 2
BASE = 0x5A_0000


def write_lines(env, awid, addr, count):
    handle = env.write(awid=awid, addr=addr, length=LINE_BEATS * count)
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


def statuses(env, handle):
    return [record.status for record in env.home.log if record.line in handle.addresses]


def check_handled(env, handle, expected, what):
    seen = statuses(env, handle)
    if seen != expected:
        env.error(f"{what}: the home handled the lines of {handle.expect.describe()} as {seen}, "
                  f"{expected} expected")


def check_refused(env, handles, what):
    for handle in handles:
        check_handled(env, handle, ["refused"] * len(handle.addresses), what)


def check_written(env, handles, what):
    for handle in handles:
        check_handled(env, handle, ["applied"] * len(handle.addresses), what)
        for line in handle.expect.lines:
            home = env.home.read_line(line.line)
            if any((line.mask >> offset) & 1 and home[offset] != line.data[offset]
                   for offset in range(bm.LINE_BYTES)):
                env.error(f"{what}: home line {line.line:#x} differs from the write")


def check_refusing(env, domains, what):
    if env.home.refused_domains() != domains:
        env.error(f"{what}: the home refuses domains {env.home.refused_domains()}, {domains} "
                  f"expected")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def per_port_strict_domain_refused(dut):
    """In per-port strict mode the whole port is one domain, so after a write-ack with error
    status every ID is refused. The refusal outlives a flush and resume, and holds for any line
    that carries domain number 0 with ordered set, also after a mode change. Relaxed lines carry
    the number too but are never refused. A reset ends it."""
    env = X1Env(dut, seed=1101, backpressure=0, gaps=0)
    await env.start()
    await env.set_dmode(bm.DMODE_PER_PORT)

    first = write_lines(env, 3, BASE, 4)
    fail_line(env, first, 2)
    later = [write_lines(env, awid, BASE + 0x1000 * (number + 1), 2)
             for number, awid in enumerate((3, 5, 9, 0, 63))]
    # A burst of no byte sends no write-line, so nothing of it can be refused
    empty = env.write(awid=7, addr=BASE + 0x8000, length=LINE_BEATS, strobes=[0, 0])
    read = env.read(arid=3, addr=BASE + 0x2_0000, length=8)
    await env.wait_all()
    check_handled(env, first, ["applied", "applied", "failed", "refused"], "the failing burst")
    check_refused(env, later, "per-port strict")
    if empty.bresp != bm.OKAY or set(read.rresp) != {bm.OKAY}:
        env.error(f"an empty burst got {empty.bresp} and a read {read.rresp}, OKAY expected")
    check_refusing(env, [0], "per-port strict")

    # A flush and resume keep the link up, so the port stays refused
    await env.flush()
    await env.wait_all()
    await env.resume()
    again = write_lines(env, 11, BASE + 0x9000, 1)
    await env.wait_all()
    check_refused(env, [again], "after a flush and resume")

    # Relaxed lines carry their per-ID numbers with ordered clear
    await env.set_dmode(bm.DMODE_RELAXED)
    relaxed = [write_lines(env, awid, BASE + 0xA000 + 0x400 * awid, 2) for awid in (0, 3)]
    await env.wait_all()
    check_written(env, relaxed, "relaxed after the refusal")

    # Per-ID mode: ID 0 has domain number 0 and is still refused
    await env.set_dmode(bm.DMODE_PER_ID)
    id_zero = write_lines(env, 0, BASE + 0xC000, 2)
    id_four = write_lines(env, 4, BASE + 0xD000, 2)
    await env.wait_all()
    check_refused(env, [id_zero], "ID 0 in per-ID mode")
    check_written(env, [id_four], "ID 4 in per-ID mode")
    if await env.reg_read(bm.REG_DOM_FAILED_LO):
        env.error("a write-ack with error status marked a domain failed")

    # The reset takes the link down and ends the refusal
    await env.reset()
    env.status_base = len(env.expected_faults)
    check_refusing(env, [], "after the reset")
    await env.set_dmode(bm.DMODE_PER_PORT)
    after = [write_lines(env, awid, BASE + 0xE000 + 0x400 * awid, 2) for awid in (3, 0)]
    await env.wait_all()
    check_written(env, after, "per-port strict after the reset")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def relaxed_write_ack_error_refuses_nothing(dut):
    """A relaxed write-line has ordered clear, so its write-ack error ends that line alone. The
    burst is answered SLVERR, its other lines and every later line of its ID are written."""
    env = X1Env(dut, seed=1102, backpressure=0, gaps=0)
    await env.start()
    await env.set_dmode(bm.DMODE_RELAXED)
    first = write_lines(env, 3, BASE, 4)
    fail_line(env, first, 1)
    later = [write_lines(env, awid, BASE + 0x1000 * (number + 1), 2)
             for number, awid in enumerate((3, 3, 0))]
    await env.wait_all()
    handled = sorted(statuses(env, first))
    if handled != ["applied", "applied", "applied", "failed"]:
        env.error(f"the home handled the failing relaxed burst as {handled}, three lines applied "
                  f"and one failed expected")
    check_written(env, later, "relaxed lines after the write-ack error")
    check_refusing(env, [], "relaxed")

    # The same ID in per-ID mode is not refused either
    await env.set_dmode(bm.DMODE_PER_ID)
    ordered = write_lines(env, 3, BASE + 0x8000, 2)
    await env.wait_all()
    check_written(env, [ordered], "per-ID after a relaxed write-ack error")
    env.check_memory()
    await env.finish()
