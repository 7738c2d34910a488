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


# PARITY
_ODD = bytes(int(bin(value).count("1") % 2 == 0) for value in range(256))


def odd_parity(value, nbytes):
    """Odd parity per byte: bit i makes byte i and the bit hold an odd number of ones."""
    low = value & ((1 << (8 * nbytes)) - 1)
    parity = 0
    for index, byte in enumerate(low.to_bytes(nbytes, "little")):
        parity |= _ODD[byte] << index
    return parity


def bad_parity_bytes(value, parity, nbytes):
    wrong = odd_parity(value, nbytes) ^ parity
    return [index for index in range(nbytes) if wrong >> index & 1]


# HEADER FLITS
def pack_header(msg, rel_class):
    value = msg.op & 0xF
    value |= int(bool(msg.err)) << ERR_BIT
    value |= int(bool(msg.pending)) << PENDING_BIT
    value |= int(bool(rel_class)) << REL_CLASS_BIT
    value |= int(bool(msg.ordered)) << ORDERED_BIT
    value |= (msg.txn & 0xFF) << TXN_SHIFT
    value |= (msg.addr & ((1 << ADDR_BITS) - 1)) << ADDR_SHIFT
    value |= (msg.mask & FULL_MASK) << MASK_SHIFT
    value |= (msg.domain & 0x3F) << DOMAIN_SHIFT
    value |= (msg.seq & 0xFF) << SEQ_SHIFT
    return value


def unpack_header(value, message_type, acquire_ops, release_ops, op_names):
    """The message and a list of format problems (reserved bits, class bit).

    The class bit is checked only on the acquire and release opcodes passed in, because the bridge
    and the home node number some opcodes apart."""
    op = value & 0xF
    msg = message_type(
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
    if op in acquire_ops + release_ops and rel_class != (op in release_ops):
        problems.append(f"rel_class={int(rel_class)} on {op_names[op]}")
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
