import random

import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import X1Env
from dv.env.fabric import FlitLog
from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RD_DATA, OP_RD_ONCE, OP_RELEASE, OP_WR_LINE

LIMIT_US = 600
FLUSH_LIMIT_CYCLES = 4000
APPLY_LIMIT_CYCLES = 2000
TRACKERS = 48
FATAL_CODE = bm.FC_AR_CTL_PAR


# HELPERS
async def watched(env, condition, cycles, what):
    """A time-out is recorded as an error, so the test goes on to its end checks."""
    try:
        await env.fabric.wait_for(condition, cycles, what)
        return True
    except AssertionError as failure:
        env.error(str(failure))
        return False


def outstanding(flits, request, response):
    asked = len(flits.messages("req", request))
    if request == OP_RD_ONCE:
        answered = sum(1 for _, channel, _ in flits.flits if channel == "dati") // 2
    else:
        answered = len(flits.messages("rsp", response))
    return asked - answered


async def time_to_safe(env, start, limit=FLUSH_LIMIT_CYCLES):
    """Polls STATE until SAFE; returns the cycles from start, or None after limit."""
    while True:
        state = await env.reg_read(bm.REG_STATE)
        if state & 3 == bm.STATE_SAFE:
            env.model.enter_safe()
            return env.fabric.now() - start
        if env.fabric.now() - start > limit:
            env.error(f"STATE {state:#x} is not SAFE {limit} cycles after the flush started")
            return None


def fatal_read(env):
    """An AR with a flipped ID parity bit: a fatal fault that starts a flush at the AR handshake."""
    handle = env.read(arid=63, addr=0x7F_0000, length=1, ar_ctl_par=(bm.CTL_ID,))
    env.relax_outstanding()
    return handle


async def check_fault_log(env, code):
    first = await env.reg_read(bm.REG_FAULT_FIRST)
    status = await env.reg_read(bm.REG_FAULT_STATUS)
    if not (first >> 31) & 1 or first & 0x1F != code:
        env.error(f"FAULT_FIRST {first:#010x}, code {code} expected")
    if not (status >> code) & 1:
        env.error(f"FAULT_STATUS {status:#010x} lacks fault {code}")


async def release_acks_later(env, cycles):
    await ClockCycles(env.dut.clk, cycles)
    env.home.release_write_acks()


def check_no_ownership(env, what):
    owned = env.home.owned_lines(0)
    if owned:
        env.error(f"{what}: bridge still owns {[hex(line) for line in owned[:4]]} at the home")


# FLUSH WITH EVERY TRACKER BUSY
@cocotb.parametrize(hold=[300, 3000])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def flush_with_every_tracker_busy(dut, hold):
    """48 get-ownerships and 48 read-onces outstanding at CMD.flush; grants and data held back."""
    env = X1Env(dut, seed=401 + hold % 7, backpressure=0, gaps=0, home_options=dict(req_credits=64))
    await env.start()
    flits = FlitLog(env.fabric)
    writes = []
    reads = []
    for number in range(TRACKERS):
        line = 0x70_0000 + 0x40 * number
        env.home.delay_next(OP_GRANT, line, hold)
        writes.append(env.write(awid=number, addr=line, length=2))
        line = 0x71_0000 + 0x40 * number
        env.home.delay_next(OP_RD_DATA, line, hold)
        reads.append(env.read(arid=number, addr=line, length=2))
    await watched(env, lambda: outstanding(flits, OP_GET_OWN, OP_GRANT) == TRACKERS
                  and outstanding(flits, OP_RD_ONCE, None) == TRACKERS, 1000, "every tracker busy")
    busy = (outstanding(flits, OP_GET_OWN, OP_GRANT), outstanding(flits, OP_RD_ONCE, None))

    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
    env.model.enter_flush()
    env.relax_outstanding()
    # Read trackers wait for their data unless the flush limit ends them by force
    for handle in writes:
        handle.expect.resp = {bm.SLVERR}
        handle.expect.lines = []
    for handle in reads:
        handle.allowed_resp = {bm.SLVERR} if hold > 1024 else {bm.OKAY}
    took = await time_to_safe(env, start)
    dut._log.info("flush with %d get-ownerships and %d read-onces outstanding, grants and data held "
                  "%d cycles: safe state after %s cycles (limit %d)", *busy, hold, took, FLUSH_LIMIT_CYCLES)
    forced = hold > 1024
    if forced:
        env.allowed_faults.update({19, 20, 21, 23})
        env.checkers.strict_seq = False
    await env.wait_all(timeout_cycles=8000)
    if forced:
        await watched(env, lambda: env.fabric.link.up, 3000, "the link after the forced end")
    await watched(env, lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    check_no_ownership(env, "after the flush")
    state = await env.reg_read(bm.REG_STATE)
    if bool((state >> 3) & 1) != forced:
        env.error(f"STATE {state:#x}: forced end {'expected' if forced else 'not expected'} after "
                  f"holding grants and data {hold} cycles")
    late = [handle for handle in reads if bm.OKAY in handle.rresp and forced]
    if late:
        env.error(f"{len(late)} reads answered OKAY after their data was ended by force")
    if not forced:
        await env.resume()
        await env.clear_failed_domains(range(TRACKERS))
        env.write(awid=1, addr=0x70_0000, length=2)
        env.read(arid=1, addr=0x71_0000, length=2)
        await env.wait_all()
    await env.finish(check_status=not forced)


# WINDOW CHANGE UNDER COHERENT TRAFFIC
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def window_change_with_48_writes_and_cpus(dut):
    """A window change on the port with 48 writes in flight while three CPUs write the same lines."""
    env = X1Env(dut, seed=411, backpressure=0.2, gaps=0, home_options=dict(req_credits=64, jitter=20))
    await env.start()
    flits = FlitLog(env.fabric)
    rng = random.Random(411)
    cpus = [env.add_cpu(agent) for agent in (1, 2, 3)]
    shared = [0x72_0000 + 0x40 * number for number in range(12)]
    env.shared_lines = set(shared)
    for _ in range(30):
        rng.choice(cpus).write(rng.choice(shared) + 32 + 8 * rng.randrange(4), env.random_bytes(8))
    for number in range(TRACKERS):
        line = shared[number] if number < len(shared) else 0x73_0000 + 0x40 * number
        env.home.delay_next(OP_GRANT, line, 150)
        env.write(awid=number % 8, addr=line, length=1, strobes=[0xFFFFFFFF])
    await watched(env, lambda: outstanding(flits, OP_GET_OWN, OP_GRANT) >= TRACKERS, 1000,
                  "48 get-ownerships outstanding")
    in_flight = int(dut.aw_count.value) - len(env.b_cycles)
    await env.set_window(1, bm.Window(en=True, size_log2=16, base=0x10_0000, target=0x20_0000), apply=False)
    await env.set_window(0, bm.Window(en=True, size_log2=32, base=0, target=0), apply=False)
    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    status = None
    while env.fabric.now() - start <= 2 * APPLY_LIMIT_CYCLES:
        status = (await env.reg_read(bm.REG_STATE) >> 4) & 7
        if status != bm.APPLY_BUSY:
            break
    took = env.fabric.now() - start
    dut._log.info("window change with %d writes in flight and CPUs running: status %d after %d cycles "
                  "(limit %d)", in_flight, status, took, APPLY_LIMIT_CYCLES)
    if in_flight < TRACKERS:
        env.error(f"only {in_flight} writes in flight at CMD.apply, {TRACKERS} wanted")
    if status != bm.APPLY_DONE:
        env.error(f"apply status {status} {took} cycles after CMD.apply, DONE expected")
    elif took > APPLY_LIMIT_CYCLES:
        env.error(f"window change took {took} cycles, the limit is {APPLY_LIMIT_CYCLES}")
    if await env._active_matches_shadow():
        env.model.apply()
    else:
        env.error("active window 1 differs from the shadow after the apply")

    # The new window 1 maps 4 GiB to 8 GiB
    moved = env.write(awid=9, addr=0x1_0000_0040, length=2)
    await env.wait_all()
    home = env.home.read_line(0x2_0000_0040)
    if moved.bresp == bm.OKAY and home != moved.expect.lines[0].data:
        env.error("write through the new window did not land at its target")
    await watched(env, lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    env.check_memory()
    await env.finish()


# A FATAL FAULT IN EVERY PHASE OF A WRITE
WRITE_PHASES = ["get_ownership_outstanding", "owned_behind_older", "committing", "write_ack_outstanding",
                "write_ack_past_limit", "w_data_missing"]


@cocotb.parametrize(phase=WRITE_PHASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fatal_fault_during_write(dut, phase):
    env = X1Env(dut, seed=420 + WRITE_PHASES.index(phase), backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    base = 0x74_0000
    lines = [base + 0x40 * number for number in range(8)]
    handles = []
    if phase == "write_ack_past_limit":
        await env.reg_write(bm.REG_FLUSH_LIMIT, 100)

    # Bring the write into its phase
    if phase == "get_ownership_outstanding":
        env.home.delay_next(OP_GRANT, lines[0], 300)
        handles.append(env.write(awid=1, addr=lines[0], length=2))
        ready = lambda: flits.messages("req", OP_GET_OWN, lines[0])
    elif phase == "owned_behind_older":
        env.home.delay_next(OP_GRANT, lines[0], 300)
        handles += [env.write(awid=2, addr=line, length=2) for line in lines[:2]]
        ready = lambda: env.home.owner(lines[1]) == 0 and flits.messages("rsp", OP_GRANT, lines[1])
    elif phase == "committing":
        handles += [env.write(awid=3, addr=line, length=2) for line in lines]
        ready = lambda: flits.messages("rsp", OP_GRANT, lines[0])
    elif phase.startswith("write_ack"):
        env.home.hold_write_acks()
        handles += [env.write(awid=4, addr=line, length=2) for line in lines]
        ready = lambda: len(flits.messages("req", OP_WR_LINE)) == len(lines)
    else:
        handles.append(env.write(awid=5, addr=lines[0], length=2, w_hold_after=0))
        ready = lambda: handles[0].aw_cycle is not None
    await watched(env, ready, 3000, f"the write in phase {phase}")
    await ClockCycles(dut.clk, 4 if phase != "committing" else 0)

    # Fatal fault, flush, safe state
    fatal = fatal_read(env)
    await watched(env, lambda: fatal.ar_cycle is not None, 200, "the fatal AR handshake")
    start = fatal.ar_cycle or env.fabric.now()
    for handle in handles:
        if phase in ("get_ownership_outstanding", "owned_behind_older", "w_data_missing",
                     "write_ack_past_limit"):
            handle.expect.resp = {bm.SLVERR}
    if phase.startswith("write_ack"):
        cocotb.start_soon(release_acks_later(env, 400 if phase == "write_ack_past_limit" else 150))
    took = await time_to_safe(env, start)
    if phase == "w_data_missing":
        env.release_w(handles[0])
    if phase == "write_ack_past_limit":
        env.allowed_faults.update({19, 20, 21, 23})
        env.checkers.strict_seq = False
    await env.wait_all(timeout_cycles=6000)
    await watched(env, lambda: env.fabric.link.up, 3000, "the link")
    await watched(env, lambda: env.home.idle(0), 6000, "the home idle toward the bridge")

    # Outcome of each burst against what the home applied
    applied = {record.line for record in env.home.log if record.status == "applied"}
    outcome = []
    for handle in handles:
        line = handle.expect.pieces[0].line
        outcome.append((hex(line), bm.RESP_NAMES.get(handle.bresp), line in applied))
        if handle.bresp == bm.OKAY and line not in applied:
            env.error(f"{phase}: B OKAY for {line:#x}, which the home never applied")
        if handle.bresp != bm.OKAY and line in applied and phase != "write_ack_past_limit":
            env.error(f"{phase}: B {bm.RESP_NAMES.get(handle.bresp)} for {line:#x}, which was written and "
                      f"acknowledged")
    written = [line in applied for line in lines[:len(handles)]]
    if written != sorted(written, reverse=True):
        env.error(f"{phase}: lines written out of domain order {written}")
    if phase == "write_ack_outstanding" and any(h.bresp != bm.OKAY for h in handles):
        env.error(f"{phase}: write-acks returned inside the flush limit, every B should be OKAY: {outcome}")
    if phase == "w_data_missing" and flits.messages("req", OP_GET_OWN, lines[0]):
        env.error(f"{phase}: the burst whose W came after the flush reached the fabric")
    if phase in ("get_ownership_outstanding", "owned_behind_older"):
        released = {msg.line for _, msg in flits.messages("req", OP_RELEASE)}
        missing = [hex(h.expect.pieces[0].line) for h in handles if h.expect.pieces[0].line not in released]
        if missing:
            env.error(f"{phase}: no release sent for {missing} after its grant")
    dut._log.info("%s: safe state %s cycles after the fatal AR, bursts %s", phase, took, outcome)
    check_no_ownership(env, phase)
    await check_fault_log(env, FATAL_CODE)
    state = await env.reg_read(bm.REG_STATE)
    if bool((state >> 3) & 1) != (phase == "write_ack_past_limit"):
        env.error(f"{phase}: STATE {state:#x} forced-end bit wrong")
    await env.finish(check_status=False)


# A FATAL FAULT IN EVERY PHASE OF A READ
READ_PHASES = ["read_once_outstanding", "read_once_past_limit", "data_partly_returned", "data_in_reorder_buffer"]


@cocotb.parametrize(phase=READ_PHASES)
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def fatal_fault_during_read(dut, phase):
    env = X1Env(dut, seed=430 + READ_PHASES.index(phase), backpressure=0, gaps=0)
    await env.start()
    flits = FlitLog(env.fabric)
    lines = [0x75_0000 + 0x40 * number for number in range(2)]
    if phase == "read_once_past_limit":
        await env.reg_write(bm.REG_FLUSH_LIMIT, 100)
    if phase in ("read_once_outstanding", "read_once_past_limit"):
        env.home.delay_next(OP_RD_DATA, lines[0], 600 if phase == "read_once_past_limit" else 250)
        read = env.read(arid=1, addr=lines[0], length=2)
        ready = lambda: flits.messages("req", OP_RD_ONCE, lines[0])
    elif phase == "data_partly_returned":
        env.home.delay_next(OP_RD_DATA, lines[1], 250)
        read = env.read(arid=2, addr=lines[0], length=4)
        ready = lambda: sum(1 for _, channel, _ in flits.flits if channel == "dati") >= 2
    else:
        env.r_sink.clear_pause_generator()
        env.r_sink.pause = True
        read = env.read(arid=3, addr=lines[0], length=4)
        ready = lambda: sum(1 for _, channel, _ in flits.flits if channel == "dati") >= 4
    await watched(env, ready, 3000, f"the read in phase {phase}")
    await ClockCycles(dut.clk, 4)

    fatal = fatal_read(env)
    await watched(env, lambda: fatal.ar_cycle is not None, 200, "the fatal AR handshake")
    start = fatal.ar_cycle or env.fabric.now()
    # Read trackers wait for their data unless the flush limit ends them by force
    forced = phase == "read_once_past_limit"
    read.allowed_resp = {bm.SLVERR} if forced else {bm.OKAY}
    if forced:
        env.allowed_faults.update({19, 20, 21, 23})
    took = await time_to_safe(env, start)
    if phase == "data_in_reorder_buffer":
        await ClockCycles(dut.clk, 20)
        env.r_sink.pause = False
    await read.wait()
    await watched(env, lambda: env.fabric.link.up, 3000, "the link")
    await watched(env, lambda: env.home.idle(0), 6000, "the home idle toward the bridge")
    dut._log.info("%s: safe state %s cycles after the fatal AR, RRESP %s", phase, took,
                  [bm.RESP_NAMES[resp] for resp in read.rresp])
    if phase == "data_partly_returned" and read.rresp[:2] != [bm.OKAY, bm.OKAY]:
        env.error(f"{phase}: the piece whose data had arrived answered {read.rresp[:2]}")
    if phase == "data_in_reorder_buffer" and bm.SLVERR in read.rresp:
        env.error(f"{phase}: data already in the reorder buffer answered {read.rresp}")
    check_no_ownership(env, phase)
    await check_fault_log(env, FATAL_CODE)
    state = await env.reg_read(bm.REG_STATE)
    if bool((state >> 3) & 1) != forced:
        env.error(f"{phase}: STATE {state:#x} forced-end bit wrong")
    await env.finish(check_status=False)
