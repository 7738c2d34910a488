from dv.model.hn_flit import (
    HALF_BYTES,
    RESP_SLVERR,
    axi_ctl_parity,
    initial_line,
    line_halves,
    odd_parity,
)
from dv.model.hn_memory import AxiMemory

LINE = 0x1_0000


def ax_pins(prefix, line, axid=0, length=1, size=5, burst=1, **fields):
    pins = {f"{prefix}valid": 1, f"{prefix}id": axid, f"{prefix}addr": line, f"{prefix}len": length,
            f"{prefix}size": size, f"{prefix}burst": burst, f"{prefix}lock": 0, f"{prefix}cache": 0,
            f"{prefix}qos": 0, f"{prefix}prot": 0, f"{prefix}addr_par": odd_parity(line, 5),
            f"{prefix}ctl_par": axi_ctl_parity(axid, length, size, burst, 0, 0, 0, 0)}
    pins.update(fields)
    return pins


def w_pins(half, strobes, last):
    return {"wvalid": 1, "wdata": half, "wstrb": strobes, "wlast": last, "wdata_par": odd_parity(half, HALF_BYTES),
            "wstrb_par": odd_parity(strobes, 4), "wlast_par": odd_parity(last, 1)}


class Master:
    """Drives the memory model as the home would, one cycle per call."""

    def __init__(self, **options):
        self.memory = AxiMemory(1, lambda line: initial_line(1, line), **options)
        self.events = []
        for name in ("ar", "r", "aw", "w", "b"):
            setattr(self.memory, f"on_{name}", lambda *args, name=name: self.events.append((name,) + args))
        self.cycle = 0

    def step(self, **pins):
        base = {"arvalid": 0, "awvalid": 0, "wvalid": 0, "rready": 1, "bready": 1}
        base.update(pins)
        self.memory.receive(self.cycle, base)
        self.cycle += 1
        return self.memory.transmit(self.cycle)

    def send(self, **pins):
        """Holds valid until the memory has taken it."""
        while True:
            ready_before = dict(self.memory.drive)
            self.step(**pins)
            if any(pins.get(f"{c}valid") and ready_before[f"{c}ready"] for c in ("ar", "aw", "w")):
                return

    def run(self, cycles):
        for _ in range(cycles):
            self.step()

    def of(self, name):
        return [event for event in self.events if event[0] == name]


def test_read_returns_memory_after_latency():
    master = Master(latency=10)
    master.send(**ax_pins("ar", LINE, axid=3))
    master.run(20)
    ar, beats = master.of("ar")[0], master.of("r")
    assert [beat[4] for beat in beats] == list(line_halves(initial_line(1, LINE)))
    assert beats[0][1] - ar[1] >= 10 and [beat[7] for beat in beats] == [0, 1]


def test_write_is_visible_only_after_its_response():
    master = Master(latency=10)
    data = bytes(range(64))
    halves = line_halves(data)
    master.send(**ax_pins("aw", LINE))
    master.send(**w_pins(halves[0], 0xFFFFFFFF, 0))
    master.send(**w_pins(halves[1], 0xFFFFFFFF, 1))
    master.send(**ax_pins("ar", LINE, axid=1))
    master.run(30)
    assert master.of("ar")[0][4] == initial_line(1, LINE), "a read ahead of the write response saw the write"
    assert master.memory.line(LINE) == data
    master.send(**ax_pins("ar", LINE, axid=2))
    assert master.of("ar")[1][4] == data


def test_protocol_checks():
    master = Master()
    master.send(**ax_pins("ar", LINE + 4, axid=40, length=0))
    master.send(**ax_pins("aw", LINE, axid=1, awctl_par=0))
    errors = " ".join(master.memory.errors)
    assert "ID 40" in errors and "LEN 0" in errors and "not line aligned" in errors
    assert "AW ID 1" in errors and "control parity" in errors


def test_injected_read_error_and_parity_flip():
    master = Master(latency=4)
    master.memory.fail_read(RESP_SLVERR, LINE)
    master.memory.flip_rdata_parity()
    master.send(**ax_pins("ar", LINE, axid=5))
    master.run(10)
    beats = master.of("r")
    assert [beat[6] for beat in beats] == [RESP_SLVERR, RESP_SLVERR]
    assert beats[0][5] != odd_parity(beats[0][4], HALF_BYTES)


def test_reads_complete_out_of_order_across_ids():
    master = Master(latency=5, interleave=0.5)
    for axid in range(8):
        master.send(**ax_pins("ar", LINE + 64 * axid, axid=axid))
    master.run(60)
    order = [beat[2] for beat in master.of("r") if beat[7]]
    assert sorted(order) == list(range(8)) and order != list(range(8))
