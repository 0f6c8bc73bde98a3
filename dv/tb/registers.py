"""APB register access by the names of sw/include/sb_regs.h."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "sb_regs.h"


def read_header(path=HEADER):
    """Every object-like #define of the header whose value is a plain integer."""
    values = {}
    pattern = re.compile(r"^\s*#define\s+(\w+)\s+\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?\s*$")
    for line in Path(path).read_text().splitlines():
        match = pattern.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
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

    async def set_table(self, cache, base, size):
        prefix = f"SB_{cache.upper()}"
        await self.write(f"{prefix}_BASE_LO", base & 0xFFFF_FFFF)
        await self.write(f"{prefix}_BASE_HI", base >> 32)
        await self.write(f"{prefix}_SIZE", size)
