"""APB register access by the names of sw/include/sb_regs.h."""

import re
from pathlib import Path

from sb_types import CACHE_NAMES, CONFIGS, NUM_FUNCTIONS

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "sb_regs.h"


def read_header(path=HEADER):
    """Every object-like #define of the header whose value is an integer expression of literals."""
    values = {}
    define = re.compile(r"^\s*#define\s+(\w+)\s+(.+?)\s*(/\*.*)?$")
    literal = re.compile(r"(0[xX][0-9a-fA-F]+|\d+)[uUlL]*")
    for line in Path(path).read_text().splitlines():
        match = define.match(line)
        if not match:
            continue
        expression = literal.sub(lambda m: str(int(m.group(1), 0)), match.group(2))
        if re.fullmatch(r"[\d\s()<>|&+*-]+", expression):
            values[match.group(1)] = int(eval(expression, {"__builtins__": {}}))
    return values


class Registers:
    def __init__(self, apb, path=HEADER):
        self.apb = apb
        self.path = path
        self._defines = None

    @property
    def defines(self):
        if self._defines is None:
            if not Path(self.path).is_file():
                raise AssertionError(f"register header {self.path} is missing, tables cannot be configured")
            self._defines = read_header(self.path)
        return self._defines

    def address(self, name):
        try:
            return self.defines[name]
        except KeyError:
            raise AssertionError(f"register {name} is not in {Path(self.path).name}") from None

    async def write(self, name, value):
        await self.apb.write(self.address(name), value & 0xFFFF_FFFF)

    async def read(self, name):
        data = await self.apb.read(self.address(name))
        return int.from_bytes(data, "little")

    def table(self, cache, word):
        """Address of word 0 (base low), 1 (base high) or 2 (size) of a cache's table block."""
        number = self.address(f"SB_CACHE_{cache.upper()}")
        return self.address("SB_TABLE_FIRST") + number * self.address("SB_TABLE_STRIDE") + 4 * word

    async def write_at(self, address, value, error_expected=False):
        await self.apb.write(address, value & 0xFFFF_FFFF, error_expected=error_expected)

    async def read_at(self, address, error_expected=False):
        data = await self.apb.read(address, error_expected=error_expected)
        return int.from_bytes(data, "little")

    async def set_table(self, cache, base, size):
        await self.write_at(self.table(cache, 0), base & 0xFFFF_FFFF)
        await self.write_at(self.table(cache, 1), base >> 32)
        await self.write_at(self.table(cache, 2), size)

    async def table_size(self, cache):
        return await self.read_at(self.table(cache, 2))

    # way masks and per-function hit counters
    async def set_way_masks(self, func, masks=None, error_expected=False):
        """Write the WAY_MASK register of a function from a dict of 4-bit masks by cache, every way elsewhere."""
        await self.write_at(way_mask_address(func), way_mask_word(masks or {}), error_expected=error_expected)

    async def way_masks(self, func):
        word = await self.read_at(way_mask_address(func))
        return {cache: (word >> (WAY_MASK_FIELD_BITS * number)) & 0xF for number, cache in enumerate(CACHE_ORDER)}

    async def func_hits(self, cache):
        return [await self.read_at(func_hit_address(cache, func)) for func in range(NUM_FUNCTIONS)]


# Reset values and stored bits of the register map
REGISTER_MAP = [
    # name, reset, bits that read back what was written
    ("SB_ID", 0x5342_0101, 0),
    ("SB_IRQ_STATUS", 0x0, 0),
    ("SB_IRQ_ENABLE", 0x0, 0x1F),
    ("SB_ERR_ENABLE", 0xF, 0xF),
    ("SB_ERR_RECORD", 0x0, 0),
    ("SB_ERR_INDEX", 0x0, 0),
    ("SB_WEIGHT0", 0x1111_1111, 0xFFFF_FFFF),
    ("SB_WEIGHT1", 0x1, 0xF),
    ("SB_PID_RESERVE", 0x8, 0xFF),
    ("SB_MAINT_FIRST", 0x0, 0xFF_FFFF),
    ("SB_MAINT_LAST", 0x0, 0xFF_FFFF),
    ("SB_MAINT_STATUS", 0x0, 0),
    ("SB_MAINT_ERROR", 0x0, 0),
    ("SB_SCRUB_INTERVAL", 0x0, 0xFFFF),
]

TABLE_WORDS = [("TABLE_BASE_LO", 0, 0xFFFF_FFC0), ("TABLE_BASE_HI", 1, 0xFFFF_FFFF), ("TABLE_SIZE", 2, 0xFFFF_FFFF)]


def register_list(registers, caches):
    """Every mapped register as (name, address, reset, stored bits)."""
    entries = [(name, registers.address(name), reset, stored) for name, reset, stored in REGISTER_MAP]
    for cache in caches:
        for name, word, stored in TABLE_WORDS:
            entries.append((f"{name}({cache})", registers.table(cache, word), 0, stored))
    return entries


# Way masks and per-function hit counters, at the offsets of the register map
WAY_MASK_FIRST = 0x800
WAY_MASK_FIELD_BITS = 4
WAY_MASK_RESET = 0x000F_FFFF
FUNC_HIT_FIRST = 0xA00
FUNC_HIT_STRIDE = 0x100
CACHE_ORDER = sorted(CACHE_NAMES, key=lambda cache: CONFIGS[cache].ctx)

# Unmapped ranges of the map, each first and last word
RESERVED_RANGES = [(0x214, 0x2FC), (0x304, 0x3FC), (0x4A0, 0x7FC), (0x900, 0x9FC), (0xF00, 0xFFC)]


def way_mask_address(func):
    return WAY_MASK_FIRST + 4 * func


def func_hit_address(cache, func):
    return FUNC_HIT_FIRST + FUNC_HIT_STRIDE * CONFIGS[cache].ctx + 4 * func


def way_mask_word(masks):
    """WAY_MASK value from 4-bit masks by cache name, 0xF for a cache not named."""
    word = 0
    for number, cache in enumerate(CACHE_ORDER):
        word |= (masks.get(cache, 0xF) & 0xF) << (WAY_MASK_FIELD_BITS * number)
    return word
