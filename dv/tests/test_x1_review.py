import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.env import X1Env, pause_generator
from dv.model import bridge as bm

LIMIT_US = 400
APPLY_LIMIT = 2000
W_OWED_LIMIT = 512


# HELPERS
async def failed_domains(env):
    low = await env.reg_read(bm.REG_DOM_FAILED_LO)
    high = await env.reg_read(bm.REG_DOM_FAILED_HI)
    return low | high << 32


async def expect_failed(env, domain, failed, when):
    value = await failed_domains(env)
    if bool((value >> domain) & 1) != failed:
        env.error(f"DOM_FAILED reads {value:#018x} {when}, bit {domain} should be {int(failed)}")


def write_lines_to(env, lines):
    return [record for record in env.home.log if record.line in lines]


def check_never_written(env, lines, what):
    for record in write_lines_to(env, set(lines)):
        env.error(f"write-line to {record.line:#x} ({record.status}) at the home for {what}")


def check_visible(env, handle, what):
    for line in handle.expect.lines:
        home = env.home.read_line(line.line)
        bad = [offset for offset in range(bm.LINE_BYTES)
               if (line.mask >> offset) & 1 and home[offset] != line.data[offset]]
        if bad:
            env.error(f"{what}: home line {line.line:#x} differs at bytes {bad[:8]}")


def piece_lines(handle):
    return [piece.line for piece in handle.expect.pieces]


async def watched(env, condition, cycles, what):
    """A time-out is recorded as an error, so the test goes on to its end checks."""
    try:
        await env.fabric.wait_for(condition, cycles, what)
        return True
    except AssertionError as failure:
        env.error(str(failure))
        return False


# FAILED DOMAINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def aw_parity_drop_fails_the_domain(dut):
    env = X1Env(dut, seed=81)
    await env.start()
    unwritten = []

    # Address byte 1 of the data burst flipped, flag right behind it
    data = env.write(awid=5, addr=0x10_0000, length=6, aw_addr_par=(1,))
    flag = env.write(awid=5, addr=0x10_1000, length=2)
    assert data.expect.resp == {bm.SLVERR} and flag.expect.resp == {bm.SLVERR}
    await data.wait()
    await flag.wait()
    unwritten += piece_lines(data) + piece_lines(flag)
    await expect_failed(env, 5, True, "after the flag's B")
    await env.check_failed_domains(clear=False)
    await env.clear_failed_domains([5])
    await expect_failed(env, 5, False, "after writing 1 to bit 5")

    # Same with a data burst that misses every window
    await env.set_window(0, bm.Window(en=True, size_log2=24, base=0, target=0))
    data = env.write(awid=5, addr=0x400_0000, length=6)
    flag = env.write(awid=5, addr=0x10_2000, length=2)
    assert data.expect.resp == {bm.DECERR} and flag.expect.resp == {bm.SLVERR}
    await data.wait()
    await flag.wait()
    unwritten += piece_lines(data) + piece_lines(flag)
    await expect_failed(env, 5, True, "after the flag behind a window miss")
    await env.check_failed_domains(clear=False)
    await env.set_window(0, bm.Window(en=True, size_log2=40, base=0, target=0))

    # Cleared by software, the domain writes again
    await env.clear_failed_domains([5])
    await expect_failed(env, 5, False, "after the second clear")
    again = env.write(awid=5, addr=0x10_3000, length=2)
    if await again.wait() != bm.OKAY:
        env.error(f"write on ID 5 after the clear answered {bm.RESP_NAMES[again.bresp]}")
    check_visible(env, again, "write after the clear")

    await env.wait_all()
    await env.fabric.wait_idle()
    check_never_written(env, unwritten, "a burst of failed domain 5")
    env.check_memory()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def failed_domain_stays_failed_after_b(dut):
    env = X1Env(dut, seed=82)
    await env.start()

    # Line 0 of the first burst is handed on before the bad beat 3
    first = env.write(awid=3, addr=0x20_0000, length=6, w_par_beat=3)
    second = env.write(awid=3, addr=0x20_1000, length=4)
    assert len(first.expect.lines) == 1 and second.expect.resp == {bm.SLVERR}
    await first.wait()

    # The flag's AW goes out only after the first burst's B
    flag = env.write(awid=3, addr=0x20_2000, length=2)
    assert flag.expect.resp == {bm.SLVERR}
    await flag.wait()
    await second.wait()
    if flag.aw_cycle is not None and flag.aw_cycle <= first.b_cycle:
        env.error(f"flag AW at cycle {flag.aw_cycle} is not after the B of cycle {first.b_cycle}")
    await expect_failed(env, 3, True, "after the flag's B")
    await env.wait_all()
    await env.fabric.wait_idle()
    await expect_failed(env, 3, True, "with the bridge idle")
    await env.check_failed_domains(clear=False)

    dropped = piece_lines(first)[1:] + piece_lines(second) + piece_lines(flag)
    check_never_written(env, dropped, "a line of failed domain 3")
    check_visible(env, first, "line handed on before the W parity error")

    # Cleared by software, the domain writes again
    await env.clear_failed_domains([3])
    await expect_failed(env, 3, False, "after writing 1 to bit 3")
    again = env.write(awid=3, addr=0x20_3000, length=2)
    if await again.wait() != bm.OKAY:
        env.error(f"write on ID 3 after the clear answered {bm.RESP_NAMES[again.bresp]}")
    check_visible(env, again, "write after the clear")
    await env.wait_all()
    env.check_memory()
    await env.finish()


# MERGED LINES
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merged_burst_b_before_next_burst_w(dut):
    env = X1Env(dut, seed=83, backpressure=0, gaps=0)
    await env.start()

    # Burst 1 ends inside line A, burst 2 takes the rest of A and goes on into B
    cases = (
        (0x30_0040, dict(addr=0x30_0000, length=3), 3),
        (0x30_1000, dict(addr=0x30_1000, length=1), 5),
        (0x30_2080, dict(addr=0x30_2080, length=1, size=4, burst=bm.INCR), 3),
    )
    for line_a, first_shape, second_length in cases:
        first = env.write(awid=7, **first_shape)
        second = env.write(awid=7, addr=line_a + 32, length=second_length, w_hold_after=1)
        assert second.expect.pieces[0].line == line_a and len(second.expect.pieces) > 1
        arrived = await watched(env, lambda: first.bresp is not None, 3000,
                                f"B of the burst ending in line {line_a:#x} with the next burst's W held")
        if arrived and first.bresp != bm.OKAY:
            env.error(f"burst ending in line {line_a:#x} answered {bm.RESP_NAMES[first.bresp]}")
        if second.w_done_cycle is not None:
            env.error("burst 2 finished its W while its beats were held back")
        merged = len(write_lines_to(env, {line_a}))
        dut._log.info("line %#x: B1 %s at cycle %s, %d write-lines to line A before burst 2's rest",
                      line_a, "OKAY" if first.bresp == bm.OKAY else first.bresp, first.b_cycle, merged)

        env.release_w(second)
        if await watched(env, lambda: second.bresp is not None, 3000, "B of burst 2"):
            if second.bresp != bm.OKAY:
                env.error(f"burst 2 at {line_a + 32:#x} answered {bm.RESP_NAMES[second.bresp]}")
        await env.wait_all()
        check_visible(env, first, f"burst 1 of line {line_a:#x}")
        check_visible(env, second, f"burst 2 of line {line_a:#x}")
    env.check_memory()
    await env.finish()


# DRAIN
class OwedBeats:
    """W beats owed by accepted write bursts, from the AW and W handshakes on the pins."""

    def __init__(self, dut, lengths):
        self.dut = dut
        self.lengths = list(lengths)
        self.aw = 0
        self.w = 0
        self.owed = 0
        self.peak = 0
        self.over = []
        self.taken_at = []  # owed beats before each AW handshake
        self.cycle = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.rst_n.value) != 1:
                continue
            before = self.owed
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.taken_at.append(before)
                self.owed += self.lengths[self.aw]
                self.aw += 1
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
                self.owed -= 1
                self.w += 1
            self.peak = max(self.peak, self.owed)
            if self.owed > W_OWED_LIMIT:
                self.over.append((self.cycle, self.owed))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def drain_with_one_byte_beats(dut):
    env = X1Env(dut, seed=84, backpressure=0, gaps=0)
    await env.start()
    rng = random.Random(84)
    bursts = 5
    counter = OwedBeats(dut, [256] * bursts)
    cocotb.start_soon(counter.run())

    # 256 one-byte beats per burst, W at about half rate
    env.w_source.set_pause_generator(pause_generator(rng, 0.5))
    writes = [env.write(awid=8 + number, addr=0x40_0000 + 0x1000 * number, length=256, size=0)
              for number in range(bursts)]
    await watched(env, lambda: counter.aw >= 3, 4000, "third 256-beat AW")
    dut._log.info("AW taken with %s W beats owed, peak %d owed", counter.taken_at, counter.peak)

    # Window change with W at full rate and one-line reads in flight
    # Clearing the generator leaves its last draw in place, so the pause is dropped by hand.
    env.w_source.clear_pause_generator()
    env.w_source.pause = False
    reads = [env.read(arid=30 + number, addr=0x50_0000 + 64 * number, length=2)
             for number in range(6)]
    await env.set_window(1, bm.Window(en=True, size_log2=16, base=0x8000, target=0x9000), apply=False)
    owed_at_apply = counter.owed
    w_at_apply = counter.w
    waiting_aw = bursts - counter.aw
    reads_in_flight = sum(1 for handle in reads if handle.ar_cycle is not None and not handle.done.is_set())
    if not reads_in_flight or not waiting_aw:
        env.error(f"at CMD.apply {reads_in_flight} reads in flight and {waiting_aw} AW waiting, "
                  f"both should be nonzero")
    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    status = None
    while env.fabric.now() - start <= 2 * APPLY_LIMIT:
        status = (await env.reg_read(bm.REG_STATE) >> 4) & 7
        if status != bm.APPLY_BUSY:
            break
    took = env.fabric.now() - start
    beats = counter.w - w_at_apply
    dut._log.info("apply with %d W beats owed, %d AW waiting and %d reads in flight: status %d "
                  "after %d cycles (limit %d), %d W beats taken meanwhile", owed_at_apply, waiting_aw,
                  reads_in_flight, status, took, APPLY_LIMIT, beats)
    if status != bm.APPLY_DONE:
        env.error(f"apply status {status} {took} cycles after CMD.apply, DONE expected")
    elif took > APPLY_LIMIT:
        env.error(f"apply took {took} cycles, the limit is {APPLY_LIMIT}")
    if await env._active_matches_shadow():
        env.model.apply()
    else:
        env.error("active window 1 differs from the shadow after the apply")

    await env.wait_all()
    for number, handle in enumerate(writes):
        if handle.bresp != bm.OKAY:
            env.error(f"256-beat burst {number} answered {bm.RESP_NAMES.get(handle.bresp)}")
    dut._log.info("W owed peak %d over the test (limit %d)", counter.peak, W_OWED_LIMIT)
    if counter.over:
        env.error(f"{len(counter.over)} cycles with more than {W_OWED_LIMIT} W beats owed, "
                  f"first {counter.over[0]}")
    env.check_memory()
    await env.finish()
