"""Field widths and packing of the sb_pkg port types."""

from dataclasses import dataclass

NUM_CLIENTS = 6
TAG_WIDTH = 8
INDEX_WIDTH = 24
OP_WIDTH = 4
FUNC_WIDTH = 6
NUM_FUNCTIONS = 64
STATUS_WIDTH = 4
PID_WIDTH = 7
CACHE_ID_WIDTH = 3
AXI_ID_WIDTH = CACHE_ID_WIDTH + PID_WIDTH
AXI_DATA_BYTES = 64
AXI_BEAT_SIZE = 6

# op_e
OP_READ = 0
OP_WRITE = 1
OP_READ_LOCK = 2
OP_WRITE_UNLOCK = 3
OP_PREFETCH = 4
OP_INVALIDATE = 5
OP_WRITEBACK = 6
OP_FLUSH = 7
OP_FORCE_UNLOCK = 8

# status_e
ST_OK = 0
ST_HOST_ERR = 1
ST_RANGE_ERR = 2
ST_LOCK_ERR = 3
ST_POISONED = 4
ST_UNSUPPORTED = 5

STATUS_NAMES = {
    ST_OK: "OK",
    ST_HOST_ERR: "HOST_ERR",
    ST_RANGE_ERR: "RANGE_ERR",
    ST_LOCK_ERR: "LOCK_ERR",
    ST_POISONED: "POISONED",
    ST_UNSUPPORTED: "UNSUPPORTED",
}

AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3


@dataclass(frozen=True)
class CacheConfig:
    name: str
    ctx: int
    sets: int
    ways: int
    line_bytes: int
    entry_bytes: int
    pids: int
    retry_depth: int
    wb_slots: int

    @property
    def entries_per_line(self):
        return self.line_bytes // self.entry_bytes

    @property
    def offset_bits(self):
        return (self.entries_per_line - 1).bit_length()

    @property
    def line_beats(self):
        return self.line_bytes // AXI_DATA_BYTES

    @property
    def entry_bits(self):
        return self.entry_bytes * 8

    @property
    def req_bits(self):
        return FUNC_WIDTH + OP_WIDTH + INDEX_WIDTH + TAG_WIDTH + self.entry_bytes + self.entry_bits

    @property
    def rsp_bits(self):
        return TAG_WIDTH + STATUS_WIDTH + self.entry_bits

    def line_of(self, index):
        return index >> self.offset_bits

    def offset_of(self, index):
        return index & (self.entries_per_line - 1)

    def set_of_line(self, line):
        return line % self.sets

    def tag_of_line(self, line):
        return line // self.sets

    def line_from(self, set_index, tag):
        return tag * self.sets + set_index


# Mirrors CfgQpc .. CfgMtt of sb_pkg
CONFIGS = {
    "qpc": CacheConfig("qpc", 0, 512, 4, 256, 256, 64, 40, 32),
    "cqc": CacheConfig("cqc", 1, 256, 4, 64, 64, 32, 40, 16),
    "srqc": CacheConfig("srqc", 2, 128, 4, 64, 64, 32, 40, 16),
    "mpt": CacheConfig("mpt", 3, 512, 4, 64, 64, 64, 40, 32),
    "mtt": CacheConfig("mtt", 4, 1024, 4, 64, 8, 128, 48, 64),
}

CACHE_NAMES = list(CONFIGS)
CACHE_BY_CTX = {cfg.ctx: cfg for cfg in CONFIGS.values()}


@dataclass
class Request:
    op: int
    index: int
    tag: int
    mask: int = 0
    data: int = 0
    func: int = 0


@dataclass
class Response:
    tag: int
    status: int
    data: int


def pack_request(cfg, req):
    word = req.func & ((1 << FUNC_WIDTH) - 1)
    word = (word << OP_WIDTH) | (req.op & 0xF)
    word = (word << INDEX_WIDTH) | (req.index & ((1 << INDEX_WIDTH) - 1))
    word = (word << TAG_WIDTH) | (req.tag & 0xFF)
    word = (word << cfg.entry_bytes) | (req.mask & ((1 << cfg.entry_bytes) - 1))
    word = (word << cfg.entry_bits) | (req.data & ((1 << cfg.entry_bits) - 1))
    return word


def unpack_request(cfg, word):
    data = word & ((1 << cfg.entry_bits) - 1)
    word >>= cfg.entry_bits
    mask = word & ((1 << cfg.entry_bytes) - 1)
    word >>= cfg.entry_bytes
    tag = word & 0xFF
    word >>= TAG_WIDTH
    index = word & ((1 << INDEX_WIDTH) - 1)
    word >>= INDEX_WIDTH
    op = word & 0xF
    word >>= OP_WIDTH
    return Request(op, index, tag, mask, data, word & ((1 << FUNC_WIDTH) - 1))


def pack_response(cfg, rsp):
    word = rsp.tag & 0xFF
    word = (word << STATUS_WIDTH) | (rsp.status & 0xF)
    word = (word << cfg.entry_bits) | (rsp.data & ((1 << cfg.entry_bits) - 1))
    return word


def unpack_response(cfg, word):
    data = word & ((1 << cfg.entry_bits) - 1)
    word >>= cfg.entry_bits
    status = word & 0xF
    word >>= STATUS_WIDTH
    return Response(word & 0xFF, status, data)


def pack_array(words, width):
    value = 0
    for position, word in enumerate(words):
        value |= (word & ((1 << width) - 1)) << (position * width)
    return value


def unpack_array(value, width, count=NUM_CLIENTS):
    mask = (1 << width) - 1
    return [(value >> (position * width)) & mask for position in range(count)]


def entry_to_bytes(cfg, value):
    return value.to_bytes(cfg.entry_bytes, "little")


def bytes_to_entry(data):
    return int.from_bytes(data, "little")


def merge_entry(cfg, old, new, mask):
    merged = bytearray(entry_to_bytes(cfg, old))
    fresh = entry_to_bytes(cfg, new)
    for position in range(cfg.entry_bytes):
        if (mask >> position) & 1:
            merged[position] = fresh[position]
    return bytes_to_entry(merged)
