import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.model import bridge as bm
from dv.model.flit import OP_WR_ACK
from dv.tests.flush_common import LinkWatch, lines_after_loss_scenario, link_lost, long_loss_scenario

LIMIT_US = 400
# Seeds whose runs reach the fault at the link loss
LONG_LOSS_SEEDS = [12, 14, 16]


# A LONG LINK LOSS WITH RELEASES WAITING FOR CREDITS
@cocotb.parametrize(seed=LONG_LOSS_SEEDS)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_completes_while_link_is_down(dut, seed):
    """Random writes and reads on four IDs; release credits stop, then the acknowledge falls for 5,000 cycles."""
    env = X1Env(dut, seed=640 + seed, backpressure=0.3, gaps=0.3)
    await env.start()
    await long_loss_scenario(env, 640 + seed)


# LINES AND READ PIECES THAT REACH THE ENGINES JUST AFTER THE LOSS
@cocotb.parametrize(k=list(range(0, 11)))
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def lines_after_loss_end_without_request(dut, k):
    """W data of one to three one-line writes and a one-line read arrive at T; the acknowledge falls at T + k."""
    env = X1Env(dut, seed=660 + k, backpressure=0, gaps=0)
    await env.start()
    await lines_after_loss_scenario(env, k)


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
