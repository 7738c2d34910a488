import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RELEASE, OP_WR_ACK, OP_WR_LINE, Msg

LIMIT_US = 800


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fabric_link_drop(dut):
    """The fabric drops its acknowledge with writes in flight: link fault, flush, link again."""
    env = X1Env(dut, seed=76, backpressure=0, gaps=0)
    await env.start()
    handles = [env.write(awid=number % 8, addr=0x45_0000 + 0x40 * number, length=2)
               for number in range(48)]
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] > 20, 5000, "traffic on REQ")
    env.log.info("fabric drops the link acknowledge at cycle %d", env.fabric.now())
    env.fabric.link_reset()
    env.expect_fault(24)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    for handle in handles:
        await handle.wait()
    await env.fabric.link_up(timeout_cycles=5000)
    await ClockCycles(dut.clk, 200)
    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"bridge owns {len(owned)} lines after the link came back")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages reached the home")
    await env.finish(check_status=False)


async def forced_end_after_header_flip(dut, seed, channel, code, bit):
    """A flipped inbound header is dropped: fatal fault, flush, link cycled so the home applies H8."""
    env = X1Env(dut, seed=seed, backpressure=0, gaps=0)
    await env.start()
    cpu = env.add_cpu(7)
    line = 0x46_0000
    if channel == "rsp":
        flip = env.fabric.inject_flip("rsp", bit, match=lambda msg: msg.op == OP_GRANT and msg.line == line)
    elif channel == "snp":
        flip = env.fabric.inject_flip("snp", bit, match=lambda msg: msg.line == line)
    else:
        flip = env.fabric.inject_flip("dati", bit, match=lambda msg: msg.line == line, beat=0)

    # Traffic that needs the flipped message, plus lines that complete normally
    handles = []
    if channel == "dati":
        read = env.read(arid=2, addr=line, length=2, check_data=False)
        read.allowed_resp = {bm.OKAY, bm.SLVERR}
    else:
        handles.append(env.write(awid=1, addr=line, length=2))
        if channel == "snp":
            def steal(cycle, seen_channel, what):
                if seen_channel == "req" and what.op == OP_GET_OWN and what.line == line:
                    cpu.write(line + 8, b"\x77" * 8)
            env.fabric.link.on_flit.append(steal)
    for number in range(8):
        handles.append(env.write(awid=2 + number, addr=0x46_1000 + 0x40 * number, length=2))
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []

    await env.fabric.wait_for(lambda: flip["done"] is not None, 5000, f"the flipped {channel} flit")
    env.log.info("flipped bit %d of a %s flit in cycle %d", bit, channel, flip["done"])
    env.expect_fault(code, flip["done"])
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    downs = env.fabric.link.counts["link_down"]
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > downs, 6000,
                              "the bridge cycling its link request")
    await env.fabric.link_up(timeout_cycles=2000)
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(cpu.idle, 2000, "the CPU request behind the lost message")

    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"bridge owns {len(owned)} lines after its link came back")
    if env.home.pending(0)["snoops"]:
        env.error("home still waits for a snoop-response from the bridge")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} does not show a forced end")

    # Resume is refused after a forced end, so only a reset brings the bridge back
    await env.reg_write(bm.REG_CMD, bm.CMD_RESUME)
    await ClockCycles(dut.clk, 20)
    state = await env.reg_read(bm.REG_STATE)
    if state & 3 != bm.STATE_SAFE:
        env.error(f"resume after a forced end left STATE {state:#x}")
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    env.write(awid=3, addr=0x46_2000, length=2)
    env.read(arid=3, addr=0x46_2000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def rsp_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 77, "rsp", 10, 8)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def snp_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 78, "snp", 9, 17)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def dati_header_parity_forces_an_end(dut):
    await forced_end_after_header_flip(dut, 79, "dati", 11, 288)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_parks_outstanding_get_ownership(dut):
    """Grants held back past the flush limit: trackers park, late grants are released."""
    env = X1Env(dut, seed=80, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    held = [0x47_0000 + 0x1000 * number for number in range(8)]
    for line in held:
        env.home.delay_next(OP_GRANT, line, 3000)
    parked = [env.write(awid=number, addr=line, length=2) for number, line in enumerate(held)]
    for handle in parked:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    done = [env.write(awid=20 + number, addr=0x47_8000 + 0x40 * number, length=2) for number in range(8)]
    for handle in done:
        await handle.wait()
    await ClockCycles(dut.clk, 100)

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=4000)
    took = env.fabric.now() - start
    env.log.info("flush completed in %d cycles", took)
    if took > 4000:
        env.error(f"flush took {took} cycles, the limit is 4,000")
    for handle in parked:
        await handle.wait()

    # Late grants come back as releases, unless the bridge cycled its link and H8 dropped them
    await env.fabric.wait_for(lambda: not env.home.deferred and env.home.idle(0), 6000, "the held grants")
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the late grants")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages at the home")
    cycled = env.fabric.link.counts["link_down"] > 0
    released = [msg.line for _, msg in flits.messages("req", OP_RELEASE) if msg.line in held]
    env.log.info("link cycled %s, held lines released %d", cycled, len(released))
    if not cycled and sorted(released) != held:
        env.error(f"late grants of {len(held)} parked lines released {len(released)} times")

    # STATE[3] tells whether resume is refused, and a link cycle follows only a forced end
    state = await env.reg_read(bm.REG_STATE)
    forced = bool((state >> 3) & 1)
    if cycled and not forced:
        env.error(f"bridge cycled its link after the flush but STATE {state:#x} shows no forced end")
    await env.clear_fault_status()
    await env.reg_write(bm.REG_CMD, bm.CMD_RESUME)
    await ClockCycles(dut.clk, 20)
    after = await env.reg_read(bm.REG_STATE)
    if forced and after & 3 != bm.STATE_SAFE:
        env.error(f"resume accepted after a forced end, STATE {after:#x}")
    if not forced and after & 3 != bm.STATE_RUN:
        env.error(f"resume refused with no fatal fault and no forced end, STATE {after:#x}")
    if after & 3 == bm.STATE_RUN:
        env.model.resume()
        again = env.write(awid=30, addr=held[0], length=2)
        await again.wait()
    await env.finish()


async def forced_end_after_egress_flip(dut, seed, point, channel, code):
    """An injected flip in an outbound header leaves with bad parity and forces an end."""
    env = X1Env(dut, seed=seed, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    cpu = env.add_cpu(8)
    line = 0x4B_0000
    for number in range(4):
        env.write(awid=number, addr=0x4B_1000 + 0x40 * number, length=2)
    await env.wait_all()

    # Bit 8 is bit 0 of the txn byte, so the flip lands in a header byte
    env.fabric.expect_bad_parity(channel, 1)
    await env.reg_write(bm.REG_INJ_CTRL, (1 << 31) | (8 << 8) | point)
    handles = [env.write(awid=9, addr=line, length=2)]
    if channel == "srsp":
        def steal(cycle, seen_channel, what):
            if seen_channel == "req" and what.op == OP_GET_OWN and what.line == line:
                cpu.write(line + 8, b"\x66" * 8)
        env.fabric.link.on_flit.append(steal)
    for number in range(4):
        handles.append(env.write(awid=10 + number, addr=0x4B_2000 + 0x40 * number, length=2))
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []
    await env.fabric.wait_for(lambda: env.fabric.link.bad_parity_allowed[channel] == 0, 5000,
                              f"the flipped {channel} flit")
    flipped = [cycle for cycle, seen, _ in flits.flits if seen == channel][-1]
    env.log.info("flipped %s flit on the pins in cycle %d", channel, flipped)
    env.expect_fault(code, flipped)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > 0, 6000,
                              "the bridge cycling its link request")
    await env.fabric.link_up(timeout_cycles=2000)
    await env.wait_all(timeout_cycles=6000)
    await env.fabric.wait_for(cpu.idle, 2000, "the CPU request")
    if env.home.owned_lines(0) or env.home.pending(0)["snoops"]:
        env.error("bridge still owns lines or owes snoop-responses after its link came back")
    state = await env.reg_read(bm.REG_STATE)
    if not (state >> 3) & 1:
        env.error(f"STATE {state:#x} does not show a forced end")
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    env.write(awid=3, addr=0x4B_3000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def req_egress_parity_forces_an_end(dut):
    await forced_end_after_egress_flip(dut, 82, 6, "req", 12)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def srsp_egress_parity_forces_an_end(dut):
    await forced_end_after_egress_flip(dut, 83, 8, "srsp", 15)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_drop_with_write_ack_outstanding(dut):
    """The fabric drops its acknowledge just after a write-line left, so the write-line is lost."""
    env = X1Env(dut, seed=84, backpressure=0, gaps=0)
    await env.start()
    line = 0x4C_0000
    dropped = []

    def drop(cycle, channel, what):
        if channel == "req" and what.op == OP_WR_LINE and what.line == line and not dropped:
            dropped.append(cycle)
            env.fabric.link_reset()

    env.fabric.link.on_flit.append(drop)
    handle = env.write(awid=1, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    await env.fabric.wait_for(lambda: dropped, 2000, "the write-line")
    env.log.info("write-line on the pins in cycle %d, acknowledge dropped", dropped[0])
    env.expect_fault(24, dropped[0])
    env.fatal_expected = True
    env.checkers.strict_seq = False
    await handle.wait()
    await env.fabric.link_up(timeout_cycles=2000)
    await ClockCycles(dut.clk, 100)
    if env.home.log:
        env.error("the home applied a write-line that was in flight when the link went down")
    if env.home.owned_lines(0):
        env.error("bridge owns lines after its link came back")
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def reset_between_data_beats(dut):
    """The bridge is reset between the two data beats of a write-line; the next write-lines pair."""
    env = X1Env(dut, seed=85, backpressure=0, gaps=0)
    await env.start()
    cut = []
    beats_at_drop = []

    def on_flit(cycle, channel, what):
        if channel == "dato" and what[1] == 0 and not cut and env.fabric.link.counts["dato"] > 6:
            cut.append(cycle)
            dut.rst_n.value = 0
        if channel == "link" and not what and not beats_at_drop:
            beats_at_drop.append(env.fabric.link.counts["dato"])

    env.fabric.link.on_flit.append(on_flit)
    for number in range(16):
        env.write(awid=number % 4, addr=0x4D_0000 + 0x40 * number, length=2)
    await env.fabric.wait_for(lambda: cut, 5000, "a first data beat")
    env.log.info("reset asserted after the first data beat in cycle %d", cut[0])
    await env.reset()
    if not beats_at_drop or beats_at_drop[0] % 2 != 1:
        env.error(f"the reset did not land between two data beats ({beats_at_drop} beats at the drop)")
    applied = len(env.home.log)
    for number in range(16):
        env.write(awid=number % 4, addr=0x4D_1000 + 0x40 * number, length=2)
    await env.wait_all()
    if len(env.home.log) != applied + 16:
        env.error(f"{len(env.home.log) - applied} write-lines after the reset, 16 expected")
    env.check_memory()
    await env.finish()


async def protocol_fault(dut, seed, provoke, code, flit_channel=None):
    """The home breaks the protocol once; the bridge reports code, flushes, and recovers by reset."""
    env = X1Env(dut, seed=seed, backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    for number in range(4):
        env.write(awid=number, addr=0x4E_1000 + 0x40 * number, length=2)
    await env.wait_all()
    await env.fabric.wait_idle()
    handles = provoke(env)
    for handle in handles:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []
    start = len(flits.flits)
    if flit_channel is not None:
        await env.fabric.wait_for(
            lambda: any(channel == flit_channel[0] and getattr(what, "op", None) == flit_channel[1]
                        for _, channel, what in flits.flits[start:]), 3000, "the provoking flit")
        trigger = next(cycle for cycle, channel, what in flits.flits[start:]
                       if channel == flit_channel[0] and getattr(what, "op", None) == flit_channel[1])
    else:
        trigger = None
    env.expect_fault(code, trigger)
    env.allowed_faults.update({19, 20, 21, 22, 23})
    env.fatal_expected = True
    env.checkers.strict_seq = False
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await env.wait_all(timeout_cycles=6000)
    await env.reset()
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    env.write(awid=5, addr=0x4E_2000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_acks_out_of_order_trip_the_watchdog(dut):
    def provoke(env):
        env.home.swap_next_acks()
        return [env.write(awid=1, addr=0x4E_0000 + 0x40 * number, length=2) for number in range(2)]

    await protocol_fault(dut, 86, provoke, 22, ("rsp", OP_WR_ACK))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def grant_to_an_idle_tracker_is_a_protocol_fault(dut):
    def provoke(env):
        env.home.inject_message(0, "rsp", Msg(OP_GRANT, txn=47))
        return []

    await protocol_fault(dut, 87, provoke, 23, ("rsp", OP_GRANT))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def write_ack_to_an_unknown_slot_is_a_protocol_fault(dut):
    def provoke(env):
        env.home.inject_message(0, "rsp", Msg(OP_WR_ACK, txn=95, domain=3, seq=9))
        return []

    await protocol_fault(dut, 88, provoke, 23, ("rsp", OP_WR_ACK))


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def credit_past_64_is_a_protocol_fault(dut):
    def provoke(env):
        env.fabric.link.extra_credits("acq", 64 - env.home.grants["acq"] + 1)
        return []

    await protocol_fault(dut, 89, provoke, 23)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def bridge_waits_for_acknowledge_low_after_reset(dut):
    """A slow fabric keeps its acknowledge high for 60 cycles after a bridge reset."""
    env = X1Env(dut, seed=91, backpressure=0, gaps=0, fabric_options=dict(ack_linger=60))
    await env.start()
    for number in range(8):
        env.write(awid=number, addr=0x4F_8000 + 0x40 * number, length=2)
    await env.wait_all()
    await env.reset(link_up=False)
    released = env.fabric.now()
    await env.fabric.link_up(timeout_cycles=1000)
    env.log.info("link up %d cycles after reset, acknowledge held until cycle %d",
                 env.fabric.now() - released, env.fabric.link.linger_until)
    if env.fabric.now() < env.fabric.link.linger_until:
        env.error("link came up while the old acknowledge was still high")
    for number in range(8):
        env.write(awid=number, addr=0x4F_9000 + 0x40 * number, length=2)
    await env.wait_all()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_drops_at_chosen_flits(dut):
    """The fabric drops its acknowledge right after a data beat, a snoop-response and a read beat."""
    env = X1Env(dut, seed=92, backpressure=0.2, gaps=0.1, home_options=dict(jitter=20))
    await env.start()
    rng = random.Random(92)
    cpus = [env.add_cpu(agent) for agent in (11, 12)]
    shared = [0x5E_0000 + 0x40 * line for line in range(8)]
    for round_number, channel in enumerate(("dato", "srsp", "dati")):
        base = 0x5F_0000 + 0x1_0000 * round_number
        handles = []
        for _ in range(60):
            if rng.random() < 0.7:
                line = rng.choice(shared + [base + 0x40 * rng.randrange(64)])
                handles.append(env.write(awid=rng.randrange(8), addr=line, length=rng.choice([1, 2, 4])))
                handles[-1].expect.resp = {bm.OKAY, bm.SLVERR}
                handles[-1].expect.lines = []
            else:
                read = env.read(arid=rng.randrange(8), addr=base + 0x8000 + 0x40 * rng.randrange(64), length=2,
                                check_data=False)
                read.allowed_resp = {bm.OKAY, bm.SLVERR}
            if rng.random() < 0.5:
                rng.choice(cpus).write(rng.choice(shared) + 40, env.random_bytes(8))
        target = 1 + rng.randrange(4)
        seen = []

        def trigger(cycle, flit_channel, what, channel=channel, seen=seen, target=target):
            if flit_channel == channel and env.fabric.link.up:
                seen.append(cycle)
                if len(seen) == target:
                    env.fabric.link_reset()

        env.fabric.link.on_flit.append(trigger)
        downs = env.fabric.link.counts["link_down"]
        await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > downs, 20000,
                                  f"a drop after {target} {channel} flits")
        env.fabric.link.on_flit.remove(trigger)
        env.log.info("round %d: acknowledge dropped after %s flit in cycle %d", round_number, channel, seen[-1])
        env.expect_fault(24, seen[-1])
        env.allowed_faults.update({19, 20, 21, 23})
        env.fatal_expected = True
        env.checkers.allow_stale = True
        env.checkers.strict_seq = False
        await env.wait_all(timeout_cycles=20000)
        await env.fabric.link_up(timeout_cycles=5000)
        await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
        await ClockCycles(dut.clk, 200)
        if env.home.owned_lines(0):
            env.error(f"round {round_number}: bridge owns {len(env.home.owned_lines(0))} lines after the link")
        if env.home.stale:
            env.error(f"round {round_number}: {env.home.stale} stale release-class messages")
        await env.reset()
        env.status_base = len(env.expected_faults)
        env.fatal_expected = False
    env.write(awid=1, addr=0x5F_F000, length=2)
    await env.wait_all()
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_writes_in_flight_and_snoops(dut):
    """A software flush with 48 writes in flight on contended lines completes within 4,000 cycles."""
    env = X1Env(dut, seed=93, backpressure=0, gaps=0, home_options=dict(jitter=30))
    await env.start()
    rng = random.Random(93)
    cpus = [env.add_cpu(agent) for agent in (13, 14, 15)]
    shared = [0x5D_0000 + 0x40 * line for line in range(12)]
    handles = []
    for number in range(48):
        line = rng.choice(shared)
        handles.append(env.write(awid=number % 8, addr=line, length=2, strobes=[0xFFFFFFFF, 0]))
        handles[-1].expect.resp = {bm.OKAY, bm.SLVERR}
        handles[-1].expect.lines = []
        rng.choice(cpus).write(rng.choice(shared) + 32 + rng.randrange(4) * 8, env.random_bytes(8))
    await env.fabric.wait_for(lambda: env.fabric.link.counts["req"] > 30, 5000, "traffic on REQ")

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=4000)
    took = env.fabric.now() - start
    env.log.info("flush completed in %d cycles", took)
    if took > 4000:
        env.error(f"flush took {took} cycles, the limit is 4,000")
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
    # Lines ended by the flush failed their per-ID domains, which stay failed until cleared
    await env.resume()
    await env.clear_failed_domains(range(8))
    again = env.write(awid=2, addr=shared[0], length=2)
    await again.wait()
    await env.finish()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def link_down_long_flush(dut):
    """Lines owned behind a held head, then the link stays down for 10,000 cycles."""
    env = X1Env(dut, seed=94, backpressure=0, gaps=0)
    await env.start()
    head = 0x5C_0000
    env.home.delay_next(OP_GRANT, head, 5000)
    handles = [env.write(awid=4, addr=head, length=2)]
    handles += [env.write(awid=4, addr=0x5C_1000 + 0x40 * number, length=2) for number in range(20)]
    for handle in handles:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    await env.fabric.wait_for(lambda: len(env.home.owned_lines(0)) >= 21, 3000, "20 lines owned behind the head")
    await ClockCycles(dut.clk, 40)

    drop = env.fabric.now()
    env.fabric.link_reset(hold=10000)
    env.expect_fault(24, drop)
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.strict_seq = False
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=4000)
    env.log.info("STATE read back %d cycles after the acknowledge fell", env.fabric.now() - drop)
    for handle in handles:
        await handle.wait()
    answered = max(handle.b_cycle for handle in handles) - drop
    env.log.info("last B %d cycles after the acknowledge fell, link up %s", answered, env.fabric.link.up)
    if answered > 4000:
        env.error(f"the open bursts were answered {answered} cycles after the link was lost, "
                  f"after the link came back")

    await env.fabric.link_up(timeout_cycles=12000)
    await ClockCycles(dut.clk, 100)
    if env.home.owned_lines(0):
        env.error(f"bridge owns {len(env.home.owned_lines(0))} lines after the link returned")
    if env.home.stale:
        env.error(f"{env.home.stale} stale release-class messages at the home")
    await env.finish(check_status=False)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def forced_end_cycles_the_link(dut):
    """A dropped grant leaves the home recording the bridge as owner until the link is cycled."""
    env = X1Env(dut, seed=95, backpressure=0, gaps=0)
    await env.start()
    cpu = env.add_cpu(5)
    line = 0x5B_0000
    flip = env.fabric.inject_flip("rsp", 8, match=lambda msg: msg.op == OP_GRANT and msg.line == line)
    handle = env.write(awid=2, addr=line, length=2)
    handle.expect.resp = {bm.SLVERR}
    handle.expect.lines = []
    await env.fabric.wait_for(lambda: flip["done"] is not None, 3000, "the flipped grant")
    if env.home.owner(line) != 0:
        env.error("the home does not record the bridge as owner of the line whose grant was dropped")
    env.expect_fault(10, flip["done"])
    env.allowed_faults.update({19, 20, 21, 23})
    env.fatal_expected = True
    env.checkers.strict_seq = False
    downs = env.fabric.link.counts["link_down"]
    await env.wait_state(bm.STATE_SAFE, timeout_cycles=6000)
    await handle.wait()

    read = cpu.read(line)
    await env.fabric.wait_for(lambda: env.fabric.link.counts["link_down"] > downs, 6000,
                              "the bridge dropping its link request")
    await env.fabric.link_up(timeout_cycles=2000)
    await env.fabric.wait_for(lambda: read.done, 3000, "the CPU read of the line")
    if env.home.owned_lines(0):
        env.error("bridge still owns lines at the home after the link restart")
    await env.finish(check_status=False)
