import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env import X1Env
from dv.model import bridge as bm

LIMIT_US = 200
MISS_BASE = 0x5_0000_0000
FOUR_GIB = bm.Window(en=True, size_log2=32, base=0, target=0)


# ADDRESS PARITY ON A BURST THAT MISSES EVERY WINDOW
@cocotb.parametrize(byte=[0, 4])
@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def address_parity_outranks_window_miss(dut, byte):
    """A write and a read beyond the only window, each with one address parity bit flipped."""
    env = X1Env(dut, seed=701 + byte, backpressure=0, gaps=0)
    await env.start()
    await env.set_window(0, FOUR_GIB)
    write = env.write(awid=2, addr=MISS_BASE + 0x40, length=2, aw_addr_par=(byte,))
    read = env.read(arid=3, addr=MISS_BASE + 0x80, length=2, ar_addr_par=(byte,))
    await env.wait_all()
    dut._log.info("address parity byte %d beyond the window: BRESP %s, RRESP %s, fault events %s", byte,
                  bm.RESP_NAMES.get(write.bresp), [bm.RESP_NAMES.get(resp) for resp in read.rresp],
                  env.fault_events)
    await env.finish()


# A FAULT_STATUS CLEAR AROUND THE FAULT'S EVENT
class ApbPins:
    """Drives one APB write at a chosen cycle, outside the APB master."""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        self.dut.s_apb_psel.value = 0
        self.dut.s_apb_penable.value = 0
        self.dut.s_apb_pwrite.value = 0

    def setup(self, addr, value):
        dut = self.dut
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = value
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_pprot.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0

    def access(self):
        self.dut.s_apb_penable.value = 1


async def miss_with_clear(env, apb, number, offset, delay):
    """A window-miss write; a clear of its status bit has its access phase offset cycles from the
    predicted event cycle (AW handshake + delay). Returns the AW and event cycles, the access
    cycle and the event cycles seen."""
    handle = env.write(awid=number % 8, addr=MISS_BASE + 0x40 * number, length=2)
    seen = len(env.fault_events)
    while handle.aw_cycle is None:
        await RisingEdge(env.dut.clk)
    access = None
    if offset is not None:
        # Values driven after edge c are those of cycle c + 1, as the monitor counts cycles
        target = handle.aw_cycle + delay + offset
        while env.fabric.now() < target - 2:
            await RisingEdge(env.dut.clk)
        if env.fabric.now() == target - 2:
            apb.setup(bm.REG_FAULT_STATUS, 1 << bm.FC_WIN_MISS)
            await RisingEdge(env.dut.clk)
            apb.access()
            await RisingEdge(env.dut.clk)
            access = env.fabric.now()
            apb.idle()
    await handle.wait()
    await ClockCycles(env.dut.clk, 20)
    events = [cycle for cycle, code in env.fault_events[seen:] if code == bm.FC_WIN_MISS]
    env.expect_fault(bm.FC_WIN_MISS, handle.aw_cycle)
    return handle.aw_cycle, access, events


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def status_clear_before_fault_keeps_bit(dut):
    """The access phase of a write of 1 to FAULT_STATUS bit 25 is swept from E - 2 to E + 9."""
    env = X1Env(dut, seed=711, backpressure=0, gaps=0)
    await env.start()
    await env.set_window(0, FOUR_GIB)
    apb = ApbPins(dut)

    # Event delay after the AW handshake, from a miss without a clear
    aw, _, events = await miss_with_clear(env, apb, 0, None, 0)
    if not events:
        env.error("no window-miss event")
        await env.finish(check_status=False)
        return
    delay = events[0] - aw
    await env.clear_fault_status()
    dut._log.info("window-miss event %d cycles after the AW handshake", delay)

    outcome = []
    for number, offset in enumerate(range(-2, 10), start=1):
        aw, access, events = await miss_with_clear(env, apb, number, offset, delay)
        status = await env.reg_read(bm.REG_FAULT_STATUS)
        irq = int(dut.fault_irq_o.value)
        bit = (status >> bm.FC_WIN_MISS) & 1
        if access is None or len(events) != 1:
            env.error(f"offset {offset}: clear at {access}, events {events}, the sweep missed its cycle")
            continue
        phase = access - events[0]
        outcome.append((phase, bit, irq))
        # A clear that takes effect before or at the edge that records the fault cannot remove it
        wanted = 1 if phase < 0 else 0
        if bit != wanted or irq != wanted:
            env.error(f"clear with its access phase at E {phase:+d}: status bit {bit}, fault_irq_o {irq}, "
                      f"{wanted} expected")
        env.status_base = len(env.expected_faults) - bit
        await env.clear_fault_status()
    dut._log.info("access phase relative to E, status bit, fault_irq_o: %s", outcome)
    await env.finish(check_status=False)
