import random

from dv.model.flit import Msg
from dv.model.flit_format import (
    FLIT_BYTES,
    FULL_MASK,
    HALF_BYTES,
    LINE_BYTES,
    bad_parity_bytes,
    decode_dat_hdr,
    encode_dat_hdr,
    line_halves,
    merge_bytes,
    odd_parity,
    pack_header,
    unpack_header,
)

__all__ = [
    "FULL_MASK", "HALF_BYTES", "LINE_BYTES", "FLIT_BYTES", "Msg", "bad_parity_bytes", "decode_dat_hdr",
    "encode_dat_hdr", "line_halves", "merge_bytes", "odd_parity",
]

# OPCODES AT THE HOME NODE
OP_RD_ONCE = 1
OP_GET_OWN = 2
OP_WR_LINE = 3
OP_RELEASE = 4
OP_SNP_INV = 5
OP_SNP_RSP = 6
OP_GRANT = 7
OP_WR_ACK = 8
OP_RD_SHARED = 9
OP_RD_UNIQUE = 10
OP_LOCK = 11
OP_LOCK_GRANT = 12
OP_UNLOCK = 13

OP_NAMES = {
    OP_RD_ONCE: "read-once",
    OP_GET_OWN: "get-ownership",
    OP_WR_LINE: "write-line",
    OP_RELEASE: "release",
    OP_SNP_INV: "snoop-invalidate",
    OP_SNP_RSP: "snoop-response",
    OP_GRANT: "grant",
    OP_WR_ACK: "write-ack",
    OP_RD_SHARED: "read-shared",
    OP_RD_UNIQUE: "read-unique",
    OP_LOCK: "lock",
    OP_LOCK_GRANT: "lock-grant",
    OP_UNLOCK: "unlock",
}

ACQUIRE_OPS = (OP_RD_ONCE, OP_GET_OWN, OP_RD_SHARED, OP_RD_UNIQUE, OP_LOCK)
RELEASE_OPS = (OP_WR_LINE, OP_RELEASE, OP_UNLOCK)
READ_OPS = (OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE)
OWNING_OPS = (OP_GET_OWN, OP_RD_UNIQUE)

# MEMORY PORT
AXI_BURST_INCR = 1
AXI_SIZE_32 = 5
AXI_LEN_LINE = 1
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# SNOOP FILTER GEOMETRY
NUM_SETS = 1024
NUM_WAYS = 8


def set_of(line):
    """Set index of a line: the low ten bits of its line address."""
    return (line >> 6) % NUM_SETS


def op_name(op):
    return OP_NAMES.get(op, f"opcode {op}")


def describe(msg):
    text = f"{op_name(msg.op)} txn={msg.txn} addr={msg.addr:#012x}"
    if msg.op in (OP_WR_LINE, OP_WR_ACK):
        text += f" dom={msg.domain} seq={msg.seq}"
    if msg.op == OP_WR_LINE:
        text += f" ord={int(msg.ordered)} mask={msg.mask:#x}"
    if msg.err:
        text += " err"
    if msg.op == OP_SNP_RSP:
        text += " PENDING" if msg.pending else " RETURNED"
    return text


# HEADER FLITS
def encode(msg, rel_class=None):
    """rel_class defaults to the opcode's class; tests pass the other value on purpose."""
    if rel_class is None:
        rel_class = msg.op in RELEASE_OPS
    return pack_header(msg, rel_class)


def decode(value):
    """The message and a list of format problems."""
    return unpack_header(value, Msg, ACQUIRE_OPS, RELEASE_OPS, OP_NAMES)


def flit_with_parity(msg, rel_class=None):
    value = encode(msg, rel_class)
    return value, odd_parity(value, FLIT_BYTES)


def beat_vector(txn, beat, err, half):
    """DAT flit fields (hdr, hpar, data, dpar) of one beat with correct parity."""
    hdr = encode_dat_hdr(txn, beat, err)
    return hdr, odd_parity(hdr, 2), half, odd_parity(half, HALF_BYTES)


# AXI CONTROL BYTES
def axi_ctl_bytes(axid, length, size, burst, lock, cache, qos, prot):
    value = axid & 0xFF
    value |= (length & 0xFF) << 8
    value |= ((lock & 1) << 5 | (size & 7) << 2 | (burst & 3)) << 16
    value |= ((cache & 0xF) << 4 | (qos & 0xF)) << 24
    value |= (prot & 7) << 32
    return value


def axi_ctl_parity(axid, length, size, burst, lock, cache, qos, prot):
    return odd_parity(axi_ctl_bytes(axid, length, size, burst, lock, cache, qos, prot), 5)


def resp_parity(axid, resp):
    return odd_parity(axid & 0xFF, 1) | odd_parity(resp & 3, 1) << 1


def rctl_parity(axid, resp, last):
    return odd_parity(axid & 0xFF, 1) | odd_parity((int(last) << 2) | (resp & 3), 1) << 1


# LINE DATA
def initial_line(seed, line):
    """Memory contents before any write: fixed per seed and line."""
    return random.Random(f"{seed}:{line:#x}").randbytes(LINE_BYTES)


def mask_of_strobes(strobes):
    return strobes[0] | strobes[1] << HALF_BYTES


def line_from_halves(halves):
    return halves[0].to_bytes(HALF_BYTES, "little") + halves[1].to_bytes(HALF_BYTES, "little")

