import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import X1Env, random_burst, random_strobes
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import ACQUIRE_OPS, OP_WR_ACK

LIMIT_US = 400
SAFE_LIMIT_CYCLES = 4000
LINK_FAULTS = {19, 20, 21, 23}
# Seeds whose runs reach the fault at the link loss
LONG_LOSS_SEEDS = [12, 14, 16]


# HELPERS
class LinkWatch:
    """Cycles in which the link went down and came up, as the fabric agent saw them."""

    def __init__(self, env):
        self.downs = []
        self.ups = []
        env.fabric.link.on_flit.append(self._seen)

    def _seen(self, cycle, channel, what):
        if channel == "link":
            (self.ups if what else self.downs).append(cycle)

    def after_loss(self, flits, lines):
        """Acquire-class flits of lines sent on a link brought up after the first loss."""
        if not self.downs:
            return []
        ups = [cycle for cycle in self.ups if cycle > self.downs[0]]
        if not ups:
            return []
        return [(cycle, msg) for cycle, channel, msg in flits.flits
                if channel == "req" and cycle >= ups[0] and msg.op in ACQUIRE_OPS and msg.line in lines]


def link_lost(env, cycle):
    env.expect_fault(24, cycle)
    env.allowed_faults.update(LINK_FAULTS)
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    env.model.enter_flush()
    env.relax_outstanding()


async def poll_safe(env, start, limit):
    while env.fabric.now() - start <= limit:
        state = await env.reg_read(bm.REG_STATE)
        if state & 3 == bm.STATE_SAFE:
            env.model.enter_safe()
            return env.fabric.now() - start
    return None


# A LONG LINK LOSS WITH RELEASES WAITING FOR CREDITS
@cocotb.parametrize(seed=LONG_LOSS_SEEDS)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_completes_while_link_is_down(dut, seed):
    """Random writes and reads on four IDs; release credits stop, then the acknowledge falls for 5,000 cycles."""
    env = X1Env(dut, seed=640 + seed, backpressure=0.3, gaps=0.3)
    await env.start()
    watch = LinkWatch(env)
    rng = random.Random(640 + seed)
    base = 0x5A_0000
    kinds = ["write"] * 60 + ["read"] * 40
    rng.shuffle(kinds)
    for kind in kinds:
        shape = random_burst(rng, base, 8192)
        if kind == "write":
            env.write(awid=rng.randrange(4), strobes=random_strobes(rng, shape["length"]), **shape)
        else:
            # The racy data check takes bursts that read each line once
            incr = shape["burst"] == bm.INCR
            env.read(arid=rng.randrange(4), racy=incr, check_data=incr, **shape)
    link = env.fabric.link
    await env.fabric.wait_for(lambda: link.counts["req"] > 20, 3000, "traffic on REQ")
    link.withhold.add("rel")
    await ClockCycles(dut.clk, rng.randint(100, 300))

    hold = 5000
    drop = env.fabric.now()
    env.fabric.link_reset(hold=hold)
    await RisingEdge(dut.clk)
    link.withhold.discard("rel")
    link_lost(env, drop)
    took = await poll_safe(env, drop, SAFE_LIMIT_CYCLES)
    dut._log.info("acknowledge low at %d for %d cycles: SAFE %s cycles later", drop, hold, took)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after the acknowledge fell, while it stays low")
    await env.wait_all(timeout_cycles=3 * hold)
    await env.fabric.link_up(timeout_cycles=2 * hold)
    await ClockCycles(dut.clk, 200)
    if took is None:
        took = await poll_safe(env, drop, 3 * hold)
        dut._log.info("SAFE %s cycles after the acknowledge fell, link down %s and up %s", took,
                      watch.downs, watch.ups)
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the link came back")
    await env.finish(check_status=False)


# LINES AND READ PIECES THAT REACH THE ENGINES JUST AFTER THE LOSS
@cocotb.parametrize(k=list(range(0, 17)))
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def lines_after_loss_end_without_request(dut, k):
    """W data of one to three one-line writes and a one-line read arrive at T; the acknowledge falls at T + k."""
    env = X1Env(dut, seed=660 + k, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    watch = LinkWatch(env)
    count = 1 + k % 3
    lines = [0x5B_8000 + 0x40 * number for number in range(count)]
    writes = [env.write(awid=number, addr=line, length=2, w_hold_after=0) for number, line in enumerate(lines)]
    await env.fabric.wait_for(lambda: all(handle.aw_cycle is not None for handle in writes), 200, "the AWs")
    await ClockCycles(dut.clk, 10)

    start = env.fabric.now()
    for handle in writes:
        env.release_w(handle)
    read_line = 0x5B_9000
    read = env.read(arid=9, addr=read_line, length=2)
    await ClockCycles(dut.clk, k)
    drop = env.fabric.now()
    env.fabric.link_reset(hold=20)
    link_lost(env, drop)
    for handle in writes:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    read.allowed_resp = {bm.SLVERR}
    took = await poll_safe(env, drop, SAFE_LIMIT_CYCLES)
    if took is None:
        env.error(f"STATE not SAFE {SAFE_LIMIT_CYCLES} cycles after the acknowledge fell")
    await env.wait_all(timeout_cycles=4000)
    await env.fabric.link_up(timeout_cycles=2000)
    await ClockCycles(dut.clk, 300)

    late = watch.after_loss(flits, set(lines) | {read_line})
    dut._log.info("W at %d, acknowledge falls at T + %d, links down %s up %s, SAFE after %s; B %s, R %s, "
                  "requests on the new link %s", start, k, watch.downs, watch.ups, took,
                  [bm.RESP_NAMES.get(handle.bresp) for handle in writes],
                  [bm.RESP_NAMES.get(resp) for resp in read.rresp], [(cycle, str(msg)) for cycle, msg in late])
    for cycle, msg in late:
        env.error(f"{msg} at cycle {cycle} on the link brought up after the loss")
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the link came back")
    await env.finish(check_status=False)


# A WRITE-ACK IN THE LAST CYCLE OF THE LINK
@cocotb.parametrize(length=[2, 4, 8], gap=[0, 1])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_ack_before_loss_is_kept(dut, length, gap):
    """The acknowledge falls gap + 1 cycles after the burst's last write-ack flit was on the pins."""
    env = X1Env(dut, seed=680 + length + gap, backpressure=0, gaps=0)
    await env.start()
    watch = LinkWatch(env)
    handle = env.write(awid=3, addr=0x5C_8000, length=length)
    lines = len(handle.expect.lines)
    acks = []
    drop = []

    def on_flit(cycle, channel, what):
        if channel == "rsp" and what.op == OP_WR_ACK and env.fabric.link.up:
            acks.append(cycle)
            if len(acks) == lines and gap == 0:
                env.fabric.link_reset(hold=20)
                drop.append(cycle + 1)

    env.fabric.link.on_flit.append(on_flit)
    await env.fabric.wait_for(lambda: len(acks) == lines, 2000, "the write-acks")
    if gap:
        await ClockCycles(dut.clk, gap)
        env.fabric.link_reset(hold=20)
        drop.append(acks[-1] + 1 + gap)
    link_lost(env, drop[0])
    handle.expect.resp = {bm.OKAY}
    await env.wait_all(timeout_cycles=4000)
    await env.fabric.link_up(timeout_cycles=2000)
    dut._log.info("%d lines, last write-ack on the pins at %d, link taken down at %s: B %s", lines,
                  acks[-1], watch.downs, bm.RESP_NAMES.get(handle.bresp))
    await ClockCycles(dut.clk, 50)
    await env.finish(check_status=False)
