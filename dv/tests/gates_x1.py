import cocotb
from cocotb.triggers import ClockCycles

from dv.env.env import CLK_NS, INJECTION_PINS, NO_INDEX, X1Env
from dv.env.fabric import FlitLog
from dv.model.flit import OP_GET_OWN
from dv.tests.gates_common import check_outputs_after_reset

LIMIT_US = 400
FULL = (1 << 32) - 1


# The reset check runs first, while the netlist still holds its power-up unknowns
@cocotb.test(timeout_time=20, timeout_unit="us")
async def control_outputs_known_after_reset(dut):
    await check_outputs_after_reset(dut, ["s_axi_"], INJECTION_PINS.values(), NO_INDEX, CLK_NS)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def line_writes_reads_and_snoops(dut):
    env = X1Env(dut, seed=91)
    await env.start()
    flits = FlitLog(env.fabric)
    cpus = [env.add_cpu(agent) for agent in range(1, 9)]
    lines = [0x60_0000 + 64 * number for number in range(12)]
    shared = [0x61_0000 + 64 * number for number in range(4)]
    env.shared_lines = set(shared)

    # A CPU asks for each line just after the bridge, so the home snoops the bridge
    def on_flit(cycle, channel, what):
        if channel != "req" or what.op != OP_GET_OWN:
            return
        if what.line in lines:
            cpus[lines.index(what.line) % 8].read(what.line)
        elif what.line in shared:
            cpus[(shared.index(what.line) + 4) % 8].write(what.line + 48, env.random_bytes(16))

    env.fabric.link.on_flit.append(on_flit)
    for number, line in enumerate(lines + shared):
        env.write(awid=number % 6, addr=line, length=2)
    await env.wait_all()

    # Full-line reads of the written lines, with CPU write-backs of the shared ones
    for number, line in enumerate(lines):
        env.read(arid=8 + number % 4, addr=line, length=2)
    for number, line in enumerate(shared):
        cpus[(number + 4) % 8].writeback(line)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await ClockCycles(dut.clk, 20)

    snoops = len(flits.messages("snp"))
    env.log.info("%d snoops reached the bridge", snoops)
    if not snoops:
        env.error("no snoop reached the bridge")
    env.check_memory()
    await env.finish()
