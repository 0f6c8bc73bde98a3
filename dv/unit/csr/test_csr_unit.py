"""Unit tests of the register block's way masks, per-function hit counters
and the reserved ranges around them. Expected values are those of the
Registers document: the map, "Way masks" and "Per-function hit counters"."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_CACHES = 5
NUM_FUNCTIONS = 64
FUNC_BITS = 6
ID_VALUE = 0x5342_0101
WAY_MASK_FIRST = 0x800
WAY_MASK_RESET = 0x000F_FFFF
FUNC_HIT_FIRST = 0xA00
FUNC_HIT_STRIDE = 0x100
COUNTER_LAG = 8
RESERVED = [(0x4A0, 0x7FC), (0x900, 0x9FC), (0xF00, 0xFFC)]


def way_mask(function):
    return WAY_MASK_FIRST + 4 * function


def func_hit(cache, function):
    return FUNC_HIT_FIRST + FUNC_HIT_STRIDE * cache + 4 * function


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.hits = {}
        self.counts = [[0] * NUM_FUNCTIONS for _ in range(NUM_CACHES)]
        self.driven = 0

    async def start(self):
        dut = self.dut
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "func_hit_valid_i",
                     "func_hit_func_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.count_hits())

    async def count_hits(self):
        """Reference counts: every hit the block's inputs hold at a clock edge."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            valid = int(dut.func_hit_valid_i.value)
            funcs = int(dut.func_hit_func_i.value)
            for cache in range(NUM_CACHES):
                if (valid >> cache) & 1:
                    function = (funcs >> (cache * FUNC_BITS)) & (NUM_FUNCTIONS - 1)
                    self.counts[cache][function] = (self.counts[cache][function] + 1) & 0xFFFF_FFFF

    def drive_hits(self, events):
        """Hits of the next cycle, one (cache, function) per cache at most."""
        valid = 0
        funcs = 0
        for cache, function in events:
            valid |= 1 << cache
            funcs |= function << (cache * FUNC_BITS)
        self.dut.func_hit_valid_i.value = valid
        self.dut.func_hit_func_i.value = funcs

    async def transfer(self, address, write=False, data=0, hits=None):
        """One APB transfer, setup then access, from a falling edge. Returns (prdata, pslverr)."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = address
        dut.pwdata_i.value = data if write else random.getrandbits(32)
        if hits:
            self.drive_hits(next(hits))
        await FallingEdge(dut.clk_i)
        dut.penable_i.value = 1
        if hits:
            self.drive_hits(next(hits))
        await ReadOnly()
        assert int(dut.pready_o.value) == 1, "PREADY low in an access phase out of reset"
        rdata = int(dut.prdata_o.value)
        error = int(dut.pslverr_o.value)
        await FallingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        if hits:
            self.drive_hits(next(hits))
        return rdata, error

    async def read(self, address, error=0):
        rdata, seen = await self.transfer(address)
        assert seen == error, f"read of {address:#05x} answered PSLVERR {seen}, expected {error}"
        return rdata

    async def write(self, address, data, error=0):
        _, seen = await self.transfer(address, True, data)
        assert seen == error, f"write of {data:#010x} to {address:#05x} answered PSLVERR {seen}, expected {error}"

    def mask_output(self, cache, function):
        word = int(self.dut.way_mask_o.value)
        return (word >> ((cache * NUM_FUNCTIONS + function) * 4)) & 0xF


def fields(value):
    return [(value >> (4 * cache)) & 0xF for cache in range(NUM_CACHES)]


@cocotb.test()
async def test_reset_and_reserved(dut):
    """ID 1.1, every mask at all ways, every hit counter at zero, and PSLVERR over the reserved ranges."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    assert await bench.read(0x000) == ID_VALUE
    for function in range(NUM_FUNCTIONS):
        value = await bench.read(way_mask(function))
        assert value == WAY_MASK_RESET, f"WAY_MASK {function} reads {value:#x} after reset"
        for cache in range(NUM_CACHES):
            assert bench.mask_output(cache, function) == 0xF
    for cache in range(NUM_CACHES):
        for function in range(NUM_FUNCTIONS):
            value = await bench.read(func_hit(cache, function))
            assert value == 0, f"FUNC_HIT of cache {cache}, function {function} reads {value:#x} after reset"

    # Reserved words read zero and write nothing, at the ends of each range
    # and at random words inside
    rng = random.Random(3)
    addresses = [end for low, high in RESERVED for end in (low, high)]
    addresses += [rng.randrange(low, high + 4, 4) for low, high in RESERVED for _ in range(8)]
    for address in addresses:
        assert await bench.read(address, error=1) == 0, f"reserved {address:#05x} reads non-zero"
        await bench.write(address, 0, error=1)
    # Unaligned addresses in the two new areas
    for address in (way_mask(3) + 1, way_mask(63) + 2, func_hit(0, 0) + 3, func_hit(4, 63) + 1):
        assert await bench.read(address, error=1) == 0
        await bench.write(address, 0x1234_5678, error=1)
    assert await bench.read(way_mask(3)) == WAY_MASK_RESET
    assert await bench.read(func_hit(4, 63)) == 0


@cocotb.test()
async def test_way_masks(dut):
    """Masks read back what was written in bits 19:0, reach the engines, and a zero field is refused."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)

    # The example of the Registers document: function 5, ways 2 and 3 of QPC
    await bench.write(0x814, 0x000F_FFFC)
    assert bench.mask_output(0, 5) == 0xC and all(bench.mask_output(c, 5) == 0xF for c in range(1, 5))
    assert await bench.read(0x814) == 0x000F_FFFC
    assert await bench.read(0x810) == WAY_MASK_RESET

    rng = random.Random(7)
    masks = [WAY_MASK_RESET] * NUM_FUNCTIONS
    masks[5] = 0x000F_FFFC
    for _ in range(300):
        function = rng.randrange(NUM_FUNCTIONS)
        value = rng.getrandbits(32)
        refused = 0 in fields(value)
        await bench.write(way_mask(function), value, error=int(refused))
        if not refused:
            masks[function] = value & 0x000F_FFFF
        for cache in range(NUM_CACHES):
            assert bench.mask_output(cache, function) == fields(masks[function])[cache], (
                f"way_mask_o of cache {cache}, function {function} after writing {value:#010x}")
    # Every field zero in turn is refused
    for cache in range(NUM_CACHES):
        value = 0x000F_FFFF & ~(0xF << (4 * cache))
        await bench.write(way_mask(9), value, error=1)
    await bench.write(way_mask(9), 0, error=1)
    for function in range(NUM_FUNCTIONS):
        value = await bench.read(way_mask(function))
        assert value == masks[function], f"WAY_MASK {function} reads {value:#x}, expected {masks[function]:#x}"


@cocotb.test()
async def test_func_hits(dut):
    """Random hits of every cache and function are counted, counters are writable and wrap."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    await FallingEdge(dut.clk_i)

    def random_hits():
        while True:
            yield [(cache, rng.randrange(NUM_FUNCTIONS) if rng.random() < 0.5 else rng.choice((0, 1, 63)))
                   for cache in range(NUM_CACHES) if rng.random() < 0.7]

    # Hits run while registers are read, as they would in use
    hits = random_hits()
    for _ in range(400):
        bench.drive_hits(next(hits))
        await FallingEdge(dut.clk_i)
    for _ in range(20):
        await bench.transfer(func_hit(rng.randrange(NUM_CACHES), rng.randrange(NUM_FUNCTIONS)), hits=hits)
    bench.drive_hits([])
    for _ in range(COUNTER_LAG):
        await FallingEdge(dut.clk_i)
    for cache in range(NUM_CACHES):
        for function in range(NUM_FUNCTIONS):
            value = await bench.read(func_hit(cache, function))
            want = bench.counts[cache][function]
            assert value == want, f"FUNC_HIT of cache {cache}, function {function} reads {value}, expected {want}"
    assert sum(map(sum, bench.counts)) > 1000

    # A write sets the value, and the counter wraps
    await bench.write(func_hit(2, 7), 0xFFFF_FFFF)
    assert await bench.read(func_hit(2, 7)) == 0xFFFF_FFFF
    bench.drive_hits([(2, 7)])
    await FallingEdge(dut.clk_i)
    bench.drive_hits([])
    for _ in range(COUNTER_LAG):
        await FallingEdge(dut.clk_i)
    assert await bench.read(func_hit(2, 7)) == 0
    assert await bench.read(func_hit(2, 6)) == bench.counts[2][6]

    # A write under a hit every cycle to the same counter: the counter then
    # holds the written value plus the hits after the write, within the lag
    written = 1000
    steady = iter(lambda: [(3, 40)], None)
    for _ in range(10):
        bench.drive_hits(next(steady))
        await FallingEdge(dut.clk_i)
    before = bench.counts[3][40]
    await bench.transfer(func_hit(3, 40), True, written, hits=steady)
    after_setup = bench.counts[3][40] - before
    for _ in range(30):
        bench.drive_hits(next(steady))
        await FallingEdge(dut.clk_i)
    bench.drive_hits([])
    for _ in range(COUNTER_LAG):
        await FallingEdge(dut.clk_i)
    later = bench.counts[3][40] - before - after_setup
    value = await bench.read(func_hit(3, 40))
    assert written + later - COUNTER_LAG <= value <= written + later + COUNTER_LAG, (
        f"FUNC_HIT of cache 3, function 40 reads {value} after writing {written} with {later} hits later")
