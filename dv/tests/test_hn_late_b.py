import cocotb

from dv.env.hn_ext import FAULT_LIMIT, HFC, ExtEnv
from dv.env.hn_scenarios import quiet_cpus
from dv.model.hn_flit import FULL_MASK, LINE_BYTES, RESP_OKAY, RESP_SLVERR, resp_parity
from dv.model.hn_memory import WRITE_ID

LIMIT_US = 200
WRITES = 6  # write-lines sent by the bridge, each to a line of its own
OUT_LIMIT = 3000  # cycles for the writes to reach the memory
STABLE = 200  # cycles without a new write at the memory before its Bs are released
B_LIMIT = 200  # cycles from the release of a B to its handshake
BPAR_RESP = 2  # B parity bit over BRESP
STOP = 1 << 1  # STATUS memory stop
FIRST_LOST = 1 << 30
FIRST_VALID = 1 << 31


class HeldB:
    """Keeps every B of the memory model off the pins until released with a response and parity flip."""

    def __init__(self, memory):
        self.memory = memory
        self.released = {}  # write index -> (bresp, bpar flip)
        self.taken = {}  # write index -> (cycle, bresp) of the handshake
        transmit, on_b = memory.transmit, memory.on_b

        def held_transmit(now):
            drive = transmit(now)
            if drive["bvalid"]:
                plan = self.released.get(memory.b_queue[0][0])
                if plan is None:
                    # The model offers the same B again in the next cycle.
                    drive["bvalid"] = 0
                else:
                    resp, flip = plan
                    drive.update(bresp=resp, bpar=resp_parity(WRITE_ID, resp) ^ flip)
            return drive

        def recorded_b(now, index, resp):
            self.taken[index] = (now, resp)
            on_b(now, index, resp)

        memory.transmit, memory.on_b = held_transmit, recorded_b

    def waiting(self):
        return [entry[0] for entry in self.memory.b_queue]

    def release(self, index, resp=RESP_OKAY, flip=0):
        self.released[index] = (resp, flip)


async def writes_out(env, held):
    """Waits until the writes at the memory stop growing in number; returns their indices."""
    count, since = -1, env.cycle
    for _ in range(OUT_LIMIT):
        if len(held.waiting()) != count:
            count, since = len(held.waiting()), env.cycle
        elif env.cycle - since >= STABLE and count:
            return held.waiting()
        await env.step()
    raise AssertionError(f"writes at the memory still changing after {OUT_LIMIT} cycles ({count} out)")


async def answer(env, held, index, resp=RESP_OKAY, flip=0):
    """Releases the B of one write; returns the cycle of its handshake."""
    held.release(index, resp, flip)
    await env.wait_for(lambda: index in held.taken, B_LIMIT,
                       f"handshake of the B of memory write {index} (BRESP {resp}, parity flip {flip})")
    return held.taken[index][0]


def events_between(env, start, end):
    return [(cycle, code) for cycle, code in env.faults.events if start <= cycle <= end]


# LATE B AFTER A MEMORY WRITE ERROR
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def late_b_after_write_error(dut):
    """Several writes wait at the memory for their B. The first B carries SLVERR, which stops memory
    writes. The later Bs of writes already at the memory then arrive: a clean one is taken without a
    fault, one with a wrong BRESP parity bit and one with SLVERR are each reported with their code and
    an event, and keep the home fatal."""
    # The reference model has no memory write errors, so it stays out of this test.
    env = ExtEnv(dut, seed=141, model=False, send_stall=0.0, mem_ready_stall=0.0, mem_valid_stall=0.0,
                 interleave=0.0)
    await env.start()
    quiet_cpus(env)
    held = HeldB(env.memory)

    # WRITES HELD AT THE MEMORY
    for number in range(WRITES):
        line = 0x7C_0000 + number * LINE_BYTES * 3
        env.bridge.write(line, bytes([0x30 + number]) * LINE_BYTES, FULL_MASK, domain=number % 4, ordered=False)
    out = await writes_out(env, held)
    dut._log.info("memory writes %s wait for their B at cycle %d", out, env.cycle)
    assert len(out) >= 4, f"only {len(out)} writes reached the memory, the test needs 4"
    assert await env.reg("FAULT_STATUS") == 0, "a fault before any B was released"
    first, clean, bad_parity, late_error = out[:4]
    aws_before = env.memory.counts["aw"]

    # FIRST B WITH SLVERR
    start = env.cycle
    taken = await answer(env, held, first, RESP_SLVERR)
    seen = await env.wait_fault(HFC["MEM_BRESP"], taken, limit=FAULT_LIMIT + 1)
    dut._log.info("first B with SLVERR taken in cycle %d, event in cycle %d", taken, seen)
    await env.wait_for(lambda: not any(port.ack_seen for port in env.ports), 400, "every acknowledge low")
    await env.cycles(FAULT_LIMIT)
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after a memory write error"
    status = await env.reg("STATUS")
    assert status & STOP, f"STATUS {status:#x} shows no memory stop after a memory write error"
    faults = await env.reg("FAULT_STATUS")
    assert faults == 1 << HFC["MEM_BRESP"], f"FAULT_STATUS {faults:#x} after the first B with SLVERR"
    codes = [code for _, code in events_between(env, start, env.cycle)]
    assert codes == [HFC["MEM_BRESP"]], f"events {codes} after the first B with SLVERR"

    # The late faults must set their bits afresh, so the log is emptied first.
    await env.clear_faults()
    assert await env.reg("FAULT_STATUS") == 0, "FAULT_STATUS not cleared"
    assert await env.reg("FAULT_FIRST") == 0, "FAULT_FIRST not cleared with FAULT_STATUS"
    await env.cycles(2)
    assert not env.faults.level("fault_fatal_o"), "fault_fatal_o high with FAULT_STATUS zero"

    # LATE B THAT PASSES ITS CHECKS
    start = env.cycle
    taken = await answer(env, held, clean)
    await env.cycles(FAULT_LIMIT + 4)
    events = events_between(env, start, env.cycle)
    faults = await env.reg("FAULT_STATUS")
    dut._log.info("clean late B taken in cycle %d: events %s, FAULT_STATUS %#x", taken, events, faults)
    assert not events, f"clean late B of memory write {clean} raised events {events}"
    assert faults == 0, f"FAULT_STATUS {faults:#x} after a clean late B"
    assert not env.faults.level("fault_fatal_o"), "fault_fatal_o rose after a clean late B"

    # LATE B WITH A WRONG PARITY BIT
    start = env.cycle
    taken = await answer(env, held, bad_parity, RESP_OKAY, flip=BPAR_RESP)
    seen = await env.wait_fault(HFC["MEM_BCTL_PAR"], taken, limit=FAULT_LIMIT + 1)
    await env.cycles(FAULT_LIMIT)
    events = events_between(env, start, env.cycle)
    faults = await env.reg("FAULT_STATUS")
    first_record = await env.reg("FAULT_FIRST")
    dut._log.info("late B with bad parity taken in cycle %d, event in cycle %d: events %s, FAULT_STATUS %#x, "
                  "FAULT_FIRST %#x", taken, seen, events, faults, first_record)
    assert [code for _, code in events] == [HFC["MEM_BCTL_PAR"]], f"events {events} after a late B with bad parity"
    assert faults == 1 << HFC["MEM_BCTL_PAR"], f"FAULT_STATUS {faults:#x} after a late B with bad parity"
    assert first_record & FIRST_VALID and first_record & 0x1F == HFC["MEM_BCTL_PAR"], \
        f"FAULT_FIRST {first_record:#x} after a late B with bad parity"
    assert not first_record & FIRST_LOST, f"FAULT_FIRST {first_record:#x} shows a lost event"
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after a late B with bad parity"

    # LATE B WITH SLVERR
    start = env.cycle
    taken = await answer(env, held, late_error, RESP_SLVERR)
    seen = await env.wait_fault(HFC["MEM_BRESP"], taken, limit=FAULT_LIMIT + 1)
    await env.cycles(FAULT_LIMIT)
    events = events_between(env, start, env.cycle)
    faults = await env.reg("FAULT_STATUS")
    dut._log.info("late B with SLVERR taken in cycle %d, event in cycle %d: events %s, FAULT_STATUS %#x", taken,
                  seen, events, faults)
    assert [code for _, code in events] == [HFC["MEM_BRESP"]], f"events {events} after a late B with SLVERR"
    expected = 1 << HFC["MEM_BCTL_PAR"] | 1 << HFC["MEM_BRESP"]
    assert faults == expected, f"FAULT_STATUS {faults:#x} after a late B with SLVERR, expected {expected:#x}"
    assert env.faults.level("fault_fatal_o"), "fault_fatal_o low after a late B with SLVERR"

    # REMAINING LATE BS, CLEAN
    start = env.cycle
    for index in out[4:]:
        await answer(env, held, index)
    await env.cycles(FAULT_LIMIT + 4)
    events = events_between(env, start, env.cycle)
    assert not events, f"clean late Bs of memory writes {out[4:]} raised events {events}"
    assert await env.reg("FAULT_STATUS") == expected, "FAULT_STATUS changed on clean late Bs"

    # STOP HELD UNTIL RESET
    assert env.memory.counts["aw"] == aws_before, \
        f"{env.memory.counts['aw'] - aws_before} memory writes issued after the memory write error"
    assert await env.reg("STATUS") & STOP, "memory stop gone before reset"
    assert not any(port.ack_seen for port in env.ports), "a link came back before reset"
    await env.reset_home()
    await env.wait_links()
    await env.finish()
