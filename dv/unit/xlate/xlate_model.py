"""Translation walk as the interface specification gives it (Translation, Walk),
with the field layouts of the MPT and MTT entries and the translation port types."""

from dataclasses import dataclass

MASK64 = (1 << 64) - 1
INDEX_LIMIT = 1 << 24

# Cache status (status_e)
ST_OK, ST_HOST_ERR, ST_RANGE_ERR, ST_LOCK_ERR, ST_POISONED, ST_UNSUPPORTED = range(6)

# Translation status (xl_status_e)
(
    XL_OK,
    XL_INVALID_KEY,
    XL_PD_MISMATCH,
    XL_ACCESS_DENIED,
    XL_OUT_OF_BOUNDS,
    XL_NOT_PRESENT,
    XL_HOST_ERR,
    XL_POISONED,
) = range(8)

STATUS_NAMES = [
    "XL_OK",
    "XL_INVALID_KEY",
    "XL_PD_MISMATCH",
    "XL_ACCESS_DENIED",
    "XL_OUT_OF_BOUNDS",
    "XL_NOT_PRESENT",
    "XL_HOST_ERR",
    "XL_POISONED",
]

FROM_MPT = {ST_RANGE_ERR: XL_INVALID_KEY, ST_HOST_ERR: XL_HOST_ERR, ST_POISONED: XL_POISONED}
FROM_MTT = {ST_RANGE_ERR: XL_NOT_PRESENT, ST_HOST_ERR: XL_HOST_ERR, ST_POISONED: XL_POISONED}

# MPT entry fields, least significant first: name, low bit, width
MPT_FIELDS = [
    ("valid", 0, 1),
    ("key", 1, 32),
    ("pd", 33, 24),
    ("access", 57, 4),
    ("levels", 61, 2),
    ("page_shift", 63, 5),
    ("virt_base", 68, 64),
    ("length", 132, 64),
    ("mtt_index", 196, 24),
    ("phys_base", 220, 64),
]
MPT_BITS = 512
MTT_BITS = 64

# Port structs, most significant field first: name, width
XL_REQ_FIELDS = [("func", 6), ("tag", 8), ("key", 32), ("pd", 24), ("access", 4), ("virt_addr", 64), ("length", 32)]
XL_RSP_FIELDS = [("tag", 8), ("status", 4), ("phys_addr", 64)]
MPT_REQ_FIELDS = [("func", 6), ("op", 4), ("index", 24), ("tag", 8), ("mask", 64), ("data", MPT_BITS)]
MPT_RSP_FIELDS = [("tag", 8), ("status", 4), ("data", MPT_BITS)]
MTT_REQ_FIELDS = [("func", 6), ("op", 4), ("index", 24), ("tag", 8), ("mask", 8), ("data", MTT_BITS)]
MTT_RSP_FIELDS = [("tag", 8), ("status", 4), ("data", MTT_BITS)]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << w), f"{name} does not fit in {w} bits"
        word = (word << w) | value
    return word


def unpack(fields, word):
    values = {}
    for name, w in reversed(fields):
        values[name] = word & ((1 << w) - 1)
        word >>= w
    return values


@dataclass
class MptEntry:
    valid: int = 0
    key: int = 0
    pd: int = 0
    access: int = 0
    levels: int = 0
    page_shift: int = 0
    virt_base: int = 0
    length: int = 0
    mtt_index: int = 0
    phys_base: int = 0

    def encode(self):
        word = 0
        for name, low, w in MPT_FIELDS:
            value = getattr(self, name)
            assert 0 <= value < (1 << w), f"MPT {name} does not fit"
            word |= value << low
        return word


@dataclass
class MttEntry:
    present: int = 0
    address: int = 0

    def encode(self):
        return (self.address << 12) | self.present


@dataclass
class Walk:
    status: int
    phys_addr: int
    mpt_reads: int
    mtt_reads: int


def walk(req, mpt_read, mtt_read):
    """Expected result of one translation.

    mpt_read(index) and mtt_read(index) return (cache status, entry) as the
    caches would answer that read."""
    key = req["key"]
    status, m = mpt_read(key >> 8)
    if status != ST_OK:
        return Walk(FROM_MPT.get(status, XL_HOST_ERR), 0, 1, 0)

    length = max(req["length"], 1)
    va = req["virt_addr"]

    def fail(code):
        return Walk(code, 0, 1, 0)

    if not m.valid or m.key != key:
        return fail(XL_INVALID_KEY)
    if m.levels > 2:
        return fail(XL_INVALID_KEY)
    if m.pd != req["pd"]:
        return fail(XL_PD_MISMATCH)
    if req["access"] & ~m.access:
        return fail(XL_ACCESS_DENIED)
    if va < m.virt_base:
        return fail(XL_OUT_OF_BOUNDS)
    if va + length > m.virt_base + m.length:
        return fail(XL_OUT_OF_BOUNDS)
    off = va - m.virt_base
    ps = m.page_shift
    if off >> ps != (off + length - 1) >> ps:
        return fail(XL_OUT_OF_BOUNDS)
    page = off >> ps
    page_offset = off & ((1 << ps) - 1)

    if m.levels == 0:
        return Walk(XL_OK, (m.phys_base + off) & MASK64, 1, 0)

    reads = 0
    if m.levels == 1:
        index = m.mtt_index + page
    else:
        directory = m.mtt_index + (page >> 3)
        if directory >= INDEX_LIMIT:
            return Walk(XL_NOT_PRESENT, 0, 1, 0)
        status, d = mtt_read(directory)
        reads += 1
        if status != ST_OK:
            return Walk(FROM_MTT.get(status, XL_HOST_ERR), 0, 1, reads)
        if not d.present:
            return Walk(XL_NOT_PRESENT, 0, 1, reads)
        index = (d.address & 0xFFFFF8) | (page & 7)
    if index >= INDEX_LIMIT:
        return Walk(XL_NOT_PRESENT, 0, 1, reads)
    status, leaf = mtt_read(index)
    reads += 1
    if status != ST_OK:
        return Walk(FROM_MTT.get(status, XL_HOST_ERR), 0, 1, reads)
    if not leaf.present:
        return Walk(XL_NOT_PRESENT, 0, 1, reads)
    return Walk(XL_OK, ((leaf.address << 12) + page_offset) & MASK64, 1, reads)
