import cocotb

from dv.env.env import (
    DATA_BYTES,
    FAULT_REPORT_LIMIT,
    Handshakes,
    SweepTraffic,
    X1Env,
    forget_refused_write_lines,
    fresh_bridge,
    sweep_env,
    wait_fault_event,
)
from dv.model import bridge as bm
from dv.model.flit import OP_GRANT

LIMIT_US = 2000
FULL = (1 << DATA_BYTES) - 1
FATAL_CODES = {2, 4, 9, 10, 11, 12, 13, 15, 16, 17}
REPORT_WAIT = 400  # cycles allowed for the traffic to carry an armed flip


# MERGE STREAMS
SHAPES = ["32-byte writes", "2-byte offset bursts", "32-byte writes, one per line"]


@cocotb.parametrize(shape=SHAPES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def merge_stream_rate(dut, shape):
    """One ID writes a contiguous buffer in pieces smaller than a line, so most lines are merged.

    The specification states no rate for partial lines, so the rate is reported and not checked.
    """
    env = X1Env(dut, seed=501, round_trip=60, credit_loop=60, backpressure=0, gaps=0)
    await env.start()
    handshakes = Handshakes(env)
    cocotb.start_soon(handshakes.run())
    base = 0x90_0000
    useful = []
    if shape == "32-byte writes":
        for number in range(600):
            env.write(awid=0, addr=base + 32 * number, length=1)
            useful.append(32)
    elif shape == "32-byte writes, one per line":
        # The same bursts without a merge, to tell the cost of a burst from that of a merge
        for number in range(600):
            env.write(awid=0, addr=base + 64 * number, length=1)
            useful.append(32)
    else:
        # Each burst writes 64 bytes from a 2-byte offset, so lines are shared at every boundary.
        # The last burst of each 4 KiB page stops at the page end, as AXI requires.
        for number in range(300):
            addr = base + 64 * number + 2
            if (addr + 64) % 4096 < 64:
                env.write(awid=0, addr=addr, length=2)
                useful += [30, 32]
            else:
                env.write(awid=0, addr=addr, length=3, strobes=[FULL, FULL, 0x3])
                useful += [30, 32, 2]
    await env.wait_all(timeout_cycles=40000)

    cycles = handshakes.cycles["w"]
    skip = len(cycles) // 4
    window = cycles[-1] - cycles[skip] + 1
    rate = sum(useful[skip:]) / window / DATA_BYTES
    total = sum(useful) / (max(env.b_cycles) - cycles[0] + 1) / DATA_BYTES
    dut._log.info("%s: %.3f of %d bytes per cycle from W beat %d to the last, %.3f from the first W to "
                  "the last B (%d write-lines for %d bytes; no floor is set)", shape, rate, DATA_BYTES, skip,
                  total, len(env.home.log), sum(useful))
    env.check_memory()
    await env.finish()


# PARITY AT THE PINS
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def pin_parity_every_bit(dut):
    """Every parity bit of AW, W and AR, and every bit of the SNP, RSP and DAT in flits, flipped at the pins."""
    env = sweep_env(dut, 511)
    await env.start()
    traffic = SweepTraffic(env)
    fatal = {"aw": 0, "ar": 0}

    # AW and AR: address parity and control parity, one byte at a time
    for kind in ("aw", "ar"):
        for group in ("addr", "ctl"):
            for byte in range(5):
                awid = traffic.number % 64
                traffic.number += 1
                line = traffic.next_line()
                options = {f"{kind}_{group}_par": (byte,)}
                if kind == "aw":
                    env.write(awid=awid, addr=line, length=2, **options)
                else:
                    env.read(arid=awid, addr=line, length=2, **options)
                await env.wait_all(timeout_cycles=2000)
                if group == "ctl" and byte in bm.FATAL_CTL_BYTES:
                    fatal[kind] += 1
                    await env.wait_state(bm.STATE_SAFE)
                    await fresh_bridge(env, relaxed=False)

    # W: every data, strobe and last parity bit on the first beat
    for lane in range(DATA_BYTES + DATA_BYTES // 8 + 1):
        handle = env.write(awid=traffic.number % 64, addr=traffic.next_line(), length=2, w_par_beat=0,
                           w_par="register")
        masks = [0, 0, 0]
        if lane < DATA_BYTES:
            masks[0] = 1 << lane
        elif lane < DATA_BYTES + 4:
            masks[1] = 1 << (lane - DATA_BYTES)
        else:
            masks[2] = 1
        env._inject("w", handle.injected_w, *masks)
    await env.wait_all(timeout_cycles=4000)

    # Inbound flits: every bit of the flit and its parity
    latencies = []
    for channel, code_of, count, kind in (
            ("snp", lambda bit: 9, 288, "snoop"),
            ("rsp", lambda bit: 10, 288, "write"),
            ("dati", lambda bit: 8 if bit < 288 else 11, 306, "read")):
        for bit in range(count):
            code = code_of(bit)
            match = (lambda msg: msg.op == OP_GRANT) if channel == "rsp" else None
            first = len(env.fault_events)
            flip = env.fabric.inject_flip(channel, bit, match=match, beat=0 if channel == "dati" else None)
            traffic.start(kind)
            await env.fabric.wait_for(lambda: flip["done"] is not None, REPORT_WAIT, f"the flipped {channel} flit")
            env.expect_fault(code, flip["done"])
            seen = await wait_fault_event(env, code, flip["done"], FAULT_REPORT_LIMIT + 4, first)
            if seen is None:
                env.error(f"{channel} bit {bit}: fault {code} not reported within {FAULT_REPORT_LIMIT} cycles")
            else:
                latencies.append(seen - flip["done"])
            if code in FATAL_CODES:
                await fresh_bridge(env, relaxed=False)
            else:
                await env.wait_all(timeout_cycles=2000)
    dut._log.info("pin flips: 10 AW, 37 W, 10 AR parity bits, 882 inbound flit bits; inbound report "
                  "latency max %d cycles", max(latencies))
    await env.wait_all(timeout_cycles=4000)
    forget_refused_write_lines(env)
    await env.finish(check_status=False)
