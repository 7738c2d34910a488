import cocotb
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverPoint

from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT, OP_RELEASE, OP_SNP_INV, OP_SNP_RSP, OP_WR_LINE

CORNERS = [
    "snoop takes a line held behind an older write",
    "zero-strobe line in a burst across a line boundary",
    "W parity error after earlier lines were written",
    "apply requested during a flush",
    "reset with a snoop unanswered",
]


@CoverPoint("top.corner", xf=lambda corner: corner, bins=CORNERS)
def _sample_corner(corner):
    pass


class CornerCover:
    """Watches one environment for the corner cases of the requirements, from its pins and models.

    Every flit comes from the fabric agent's callbacks, so the bridge's own state is never read.
    """

    def __init__(self, env):
        self.env = env
        self.requested = {}  # line -> cycle of the open get-ownership, in request order
        self.granted = set()  # lines owned and not yet written or released
        self.stolen = set()  # owned lines taken by a snoop while an older write was open
        self.snoops = 0  # snoops sent to the bridge and not yet answered
        self.write_lines = {}  # translated line -> cycles of its write-lines
        self.seen = set()
        self.writes = None
        self.taken = 0
        self.pending = []
        env.fabric.link.on_flit.append(self._flit)
        self.task = cocotb.start_soon(self._watch())

    def hit(self, corner):
        self.seen.add(corner)
        _sample_corner(corner)

    # FABRIC
    def _flit(self, cycle, channel, what):
        if channel == "link":
            if not what:
                if self.env.in_reset and self.snoops:
                    self.hit(CORNERS[4])
                self.requested.clear()
                self.granted.clear()
                self.stolen.clear()
                self.snoops = 0
            return
        op = getattr(what, "op", None)
        if op is None:
            return
        line = what.line
        if channel == "req" and op == OP_GET_OWN:
            if line in self.stolen:
                self.stolen.discard(line)
                self.hit(CORNERS[0])
            self.requested[line] = cycle
        elif channel == "req" and op in (OP_WR_LINE, OP_RELEASE):
            self.requested.pop(line, None)
            self.granted.discard(line)
            if op == OP_WR_LINE:
                self.write_lines.setdefault(line, []).append(cycle)
        elif channel == "rsp" and op == OP_GRANT and line in self.requested:
            self.granted.add(line)
        elif channel == "snp" and op == OP_SNP_INV:
            self.snoops += 1
            mine = self.requested.get(line)
            if line in self.granted and any(start < mine for start in self.requested.values()):
                self.stolen.add(line)
            self.granted.discard(line)
        elif channel == "srsp" and op == OP_SNP_RSP:
            self.snoops = max(0, self.snoops - 1)

    # AXI AND APB
    async def _watch(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk)
        apb = [getattr(dut, f"s_apb_{name}") for name in ("psel", "penable", "pwrite", "pready")]
        while True:
            await edge
            writes = getattr(self.env, "writes", [])
            if writes is not self.writes:
                self.writes = writes
                self.taken = 0
                self.pending = []
            self.pending += writes[self.taken:]
            self.taken = len(writes)
            self.pending = [handle for handle in self.pending if not self._write(handle)]
            try:
                access = all(int(pin.value) for pin in apb)
            except ValueError:
                continue
            if access and int(dut.s_apb_paddr.value) == bm.REG_CMD:
                command = int(dut.s_apb_pwdata.value)
                if command & bm.CMD_APPLY and self.env.model.state == bm.STATE_FLUSH:
                    self.hit(CORNERS[3])

    def _write(self, handle):
        """Samples a burst once it is answered or lost, and says whether it is done with."""
        if handle.lost:
            return True
        if handle.bad_w_cycle is not None and handle.injected_w is not None:
            if self._late_parity(handle):
                return True
        if handle.bresp is None:
            return False
        expect = handle.expect
        if handle.bresp == bm.OKAY and len(expect.pieces) > 1 and expect.null_pieces:
            self.hit(CORNERS[1])
        return True

    def _late_parity(self, handle):
        expect = handle.expect
        beat = handle.injected_w - handle.first_w
        piece = next(index for index, p in enumerate(expect.pieces) if beat in p.beats)
        if piece == 0:
            return False
        for line in expect.lines:
            if any(cycle < handle.bad_w_cycle for cycle in self.write_lines.get(line.line, ())):
                self.hit(CORNERS[2])
                return True
        return False
