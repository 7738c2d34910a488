import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dv.env.env_x4 import X4Env

HELD = 3
BEATS_PER_LINE = 4


@cocotb.test(timeout_time=200, timeout_unit="us")
async def bready_held_with_three_ids(dut):
    """Port 3 holds BREADY low while three writes of three IDs complete. Its B stays stable at the
    pins until BREADY rises, and every B then arrives in order per ID."""
    env = X4Env(dut, seed=901, backpressure=0, gaps=0)
    await env.start()
    env.hold_ready(HELD, b=True)
    for number in range(3):
        env.write(awid=number, addr=0x400_0000 + 0x100 * number, length=BEATS_PER_LINE, port=HELD)

    # The harness flags a B that changes while stalled; here the pins are also logged
    last = None
    for _ in range(400):
        await RisingEdge(dut.clk)
        pins = tuple(int(getattr(dut, f"s{HELD}_axi_{name}").value)
                     for name in ("bvalid", "bid", "bresp"))
        if pins != last and pins[0]:
            dut._log.info("cycle %d: port %d offers B ID %d resp %d with BREADY low",
                          env.fabric.now(), HELD, pins[1], pins[2])
        last = pins
    env.hold_ready(HELD, b=False)
    await env.wait_all()
    await ClockCycles(dut.clk, 10)
    env.check_memory()
    await env.finish()
