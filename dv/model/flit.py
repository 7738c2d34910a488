from dataclasses import dataclass, field

# The bridge's models and tests take the format's names from this module.
from dv.model.flit_format import (
    ADDR_BITS,
    ADDR_SHIFT,
    DOMAIN_BITS,
    DOMAIN_SHIFT,
    ERR_BIT,
    FLIT_BITS,
    FLIT_BYTES,
    FULL_MASK,
    HALF_BYTES,
    LINE_BYTES,
    MASK_SHIFT,
    OP_SHIFT,
    ORDERED_BIT,
    PENDING_BIT,
    REL_CLASS_BIT,
    SEQ_SHIFT,
    TXN_SHIFT,
    USED_BITS,
    bad_parity_bytes,
    decode_dat_hdr,
    encode_dat_hdr,
    line_halves,
    line_of,
    merge_bytes,
    odd_parity,
    pack_header,
    unpack_header,
)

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
    return pack_header(msg, msg.op in RELEASE_OPS)


def decode_flit(value):
    """Returns the message and a list of format problems (reserved bits, class bit)."""
    return unpack_header(value, Msg, ACQUIRE_OPS, RELEASE_OPS, OP_NAMES)
