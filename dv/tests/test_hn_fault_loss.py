import cocotb

from dv.env.hn_ext import FAULT_LIMIT, HFC, ExtEnv
from dv.env.hn_scenarios import completed, quiet_cpus
from dv.model.hn_flit import LINE_BYTES, OP_RD_ONCE, RESP_SLVERR

LIMIT_US = 400
BEATS = 2  # R beats per line
FIRST_LOST = 1 << 30
FIRST_VALID = 1 << 31


# MEMORY PORT DROPS A REPEAT
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_port_drop_sets_events_lost(dut):
    """Both R beats of a read carry SLVERR and bad data parity, so the RRESP and R data parity
    sources of the memory port fire together twice in a row. Every fault sets its status bit, and
    FAULT_FIRST [30] is set exactly when fewer events than faults left on fault_event_o."""
    env = ExtEnv(dut, seed=131, send_stall=0.0, mem_valid_stall=0.0, mem_ready_stall=0.0, interleave=0.0)
    await env.start()
    quiet_cpus(env)
    cpu = env.cpu(1)
    codes = (HFC["MEM_RRESP"], HFC["MEM_RDATA_PAR"])
    lost_reads = 0
    for step in range(3):
        line = 0x7A_0000 + step * LINE_BYTES * 3
        env.memory.fail_read(RESP_SLVERR, line)
        env.memory.flip_rdata_parity(BEATS)
        env.ports[1].bad_dpar_allowed += BEATS
        since = env.cycle
        count = len(cpu.completed)
        assert cpu.request(OP_RD_ONCE, line)
        await completed(env, cpu, OP_RD_ONCE, line, count)
        assert env.ports[1].bad_dpar_allowed == 0, f"read {step}: the bad R data parity did not reach DAT out"
        last_beat = max(c for c in env.core.handshakes["r"] if c >= since)
        await env.cycles(FAULT_LIMIT + 4)

        events = [code for code in env.faults.codes(since) if code in codes]
        status = await env.reg("FAULT_STATUS")
        first = await env.reg("FAULT_FIRST")
        dut._log.info("read %d: events %s, FAULT_STATUS %#x, FAULT_FIRST %#x, last R beat in cycle %d",
                      step, events, status, first, last_beat)
        for code in codes:
            assert status >> code & 1, f"read {step}: FAULT_STATUS {status:#x} lacks code {code}"
            assert code in events, f"read {step}: no event of code {code} among {events}"
        assert status & ~sum(1 << code for code in codes) == 0, f"read {step}: FAULT_STATUS {status:#x}"
        assert len(events) <= 2 * BEATS, f"read {step}: {len(events)} events for {2 * BEATS} faults"
        assert first & FIRST_VALID and first & 0x1F in codes, f"read {step}: FAULT_FIRST {first:#x}"
        lost = len(events) < 2 * BEATS
        lost_reads += lost
        assert bool(first & FIRST_LOST) == lost, \
            f"read {step}: {len(events)} events for {2 * BEATS} faults but FAULT_FIRST {first:#x}"
        await env.clear_faults()
        assert await env.reg("FAULT_FIRST") == 0, "FAULT_FIRST not cleared with FAULT_STATUS"
    # A run without a drop checks nothing this test is for, so it fails
    assert lost_reads, "no read lost an event, so the memory port dropped no fault"
    assert not env.faults.level("fault_fatal_o"), "RRESP and R data parity errors are only logged"
    await env.finish()
