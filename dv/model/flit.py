from dataclasses import dataclass, field

# OPCODES
OP_NONE = 0
OP_RD_ONCE = 1
OP_GET_OWN = 2
OP_WR_LINE = 3
OP_RELEASE = 4
OP_SNP_INV = 5
OP_SNP_RSP = 6
OP_GRANT = 7
OP_WR_ACK = 8

# Read-shared exists only between the home and the CPU models, never on the bridge's pins.
OP_RD_SHARED = 14
OP_RD_DATA = 15

OP_NAMES = {
    OP_NONE: "none",
    OP_RD_ONCE: "read-once",
    OP_GET_OWN: "get-ownership",
    OP_WR_LINE: "write-line",
    OP_RELEASE: "release",
    OP_SNP_INV: "snoop-invalidate",
    OP_SNP_RSP: "snoop-response",
    OP_GRANT: "grant",
    OP_WR_ACK: "write-ack",
    OP_RD_SHARED: "read-shared",
    OP_RD_DATA: "read-data",
}

ACQUIRE_OPS = (OP_RD_ONCE, OP_GET_OWN, OP_RD_SHARED)
RELEASE_OPS = (OP_WR_LINE, OP_RELEASE)

LINE_BYTES = 64
HALF_BYTES = 32
FLIT_BYTES = 32
FLIT_BITS = 256
FULL_MASK = (1 << LINE_BYTES) - 1

# FLIT FIELDS
OP_SHIFT = 0
ERR_BIT = 4
PENDING_BIT = 5
REL_CLASS_BIT = 6
ORDERED_BIT = 7
TXN_SHIFT = 8
ADDR_SHIFT = 16
ADDR_BITS = 40
MASK_SHIFT = 56
DOMAIN_SHIFT = 120
DOMAIN_BITS = 6
SEQ_SHIFT = 128
USED_BITS = 136


def line_of(addr):
    return addr & ~(LINE_BYTES - 1)


def odd_parity(value, nbytes):
    """Odd parity per byte: bit i makes byte i and the bit hold an odd number of ones."""
    parity = 0
    for i in range(nbytes):
        if bin((value >> (8 * i)) & 0xFF).count("1") % 2 == 0:
            parity |= 1 << i
    return parity


def bad_parity_bytes(value, parity, nbytes):
    return [i for i in range(nbytes) if (odd_parity(value, nbytes) >> i) & 1 != (parity >> i) & 1]


@dataclass
class Msg:
    op: int
    txn: int = 0
    addr: int = 0
    mask: int = 0
    domain: int = 0
    seq: int = 0
    ordered: bool = False
    err: bool = False
    pending: bool = False
    data: bytes = None  # whole line, for CPU agents and read data
    meta: dict = field(default_factory=dict)

    @property
    def rel_class(self):
        return self.op in RELEASE_OPS

    @property
    def line(self):
        return line_of(self.addr)

    def __str__(self):
        text = f"{OP_NAMES.get(self.op, self.op)} txn={self.txn} addr={self.addr:#012x}"
        if self.op in (OP_WR_LINE, OP_WR_ACK):
            text += f" dom={self.domain} seq={self.seq}"
        if self.op == OP_WR_LINE:
            text += f" mask={self.mask:#018x} ord={int(self.ordered)}"
        if self.err:
            text += " err"
        if self.op == OP_SNP_RSP:
            text += " PENDING" if self.pending else " RETURNED"
        return text


# HEADER FLITS
def encode_flit(msg):
    value = msg.op & 0xF
    value |= int(bool(msg.err)) << ERR_BIT
    value |= int(bool(msg.pending)) << PENDING_BIT
    value |= int(msg.op in RELEASE_OPS) << REL_CLASS_BIT
    value |= int(bool(msg.ordered)) << ORDERED_BIT
    value |= (msg.txn & 0xFF) << TXN_SHIFT
    value |= (msg.addr & ((1 << ADDR_BITS) - 1)) << ADDR_SHIFT
    value |= (msg.mask & FULL_MASK) << MASK_SHIFT
    value |= (msg.domain & 0x3F) << DOMAIN_SHIFT
    value |= (msg.seq & 0xFF) << SEQ_SHIFT
    return value


def decode_flit(value):
    """Returns the message and a list of format problems (reserved bits, class bit)."""
    op = value & 0xF
    msg = Msg(
        op=op,
        err=bool((value >> ERR_BIT) & 1),
        pending=bool((value >> PENDING_BIT) & 1),
        ordered=bool((value >> ORDERED_BIT) & 1),
        txn=(value >> TXN_SHIFT) & 0xFF,
        addr=(value >> ADDR_SHIFT) & ((1 << ADDR_BITS) - 1),
        mask=(value >> MASK_SHIFT) & FULL_MASK,
        domain=(value >> DOMAIN_SHIFT) & 0x3F,
        seq=(value >> SEQ_SHIFT) & 0xFF,
    )
    problems = []
    rel_class = bool((value >> REL_CLASS_BIT) & 1)
    if op in ACQUIRE_OPS + RELEASE_OPS and rel_class != (op in RELEASE_OPS):
        problems.append(f"rel_class={int(rel_class)} on {OP_NAMES[op]}")
    if value >> USED_BITS:
        problems.append("reserved bytes 17..31 not zero")
    if (value >> (DOMAIN_SHIFT + DOMAIN_BITS)) & 0x3:
        problems.append("reserved bits of byte 15 not zero")
    if msg.addr & (LINE_BYTES - 1):
        problems.append("address bits 5:0 not zero")
    return msg, problems


# DATA FLITS
def encode_dat_hdr(txn, beat, err=False):
    return (txn & 0xFF) | (int(beat) & 1) << 8 | int(bool(err)) << 9


def decode_dat_hdr(value):
    problems = []
    if value >> 10:
        problems.append("reserved header bits not zero")
    return (value & 0xFF, (value >> 8) & 1, bool((value >> 9) & 1)), problems


def line_halves(data):
    return (int.from_bytes(data[:HALF_BYTES], "little"), int.from_bytes(data[HALF_BYTES:], "little"))


def merge_bytes(old, new, mask):
    out = bytearray(old)
    for i in range(LINE_BYTES):
        if (mask >> i) & 1:
            out[i] = new[i]
    return bytes(out)
